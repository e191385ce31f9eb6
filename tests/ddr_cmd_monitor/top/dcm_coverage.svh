// Functional coverage of the top-level bench: the monitor's reports and
// status as they appear on the pins, and the legality rows the stimulus
// drove. Read from the coverage data file after the run.

// The sample argument of cg_legality is reported as hiding itself, and the
// covergroups' own members and the sampled values as unused.
/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNUSEDSIGNAL */

class dcm_coverage;
  dcm_vif_t           vif;
  dcm_ctrl_stim       stim;
  // Values of the sample being taken.
  bit                 rpt_outcome;
  bit           [3:0] rpt_reason;
  bit                 rpt_dir;
  int                 rpt_bank;
  bit           [1:0] rpt_row_flag;
  bit           [1:0] rpt_burst_flag;
  int                 occ;
  bit           [4:0] pulse;
  bit           [1:0] mode_res;
  bit                 cfg_pending;
  // A DATA_INCOMPLETE report shown first in the cycle of its class's pulse:
  // loaded in the S1 cycle of its missed beat. At most one window is active,
  // so the pulse of that cycle is this report's own.
  bit                 incomplete_at_miss;
  // A kept slot loaded ahead of a transaction finishing now: in an S1 cycle
  // after a stall, the register took a slot kept during it while another
  // transaction finished in step 2. The stimulus view counts those cycles
  // from the driven pins; a cycle that raised the count samples the bin.
  bit                 kept_ahead;
  int unsigned        kept_ahead_seen;
  bit                 prev_valid;
  bit                 prev_ready;

  covergroup cg_report;
    outcome_x_reason: coverpoint {
      rpt_outcome, rpt_reason
    } {
      bins complete = {5'h00};
      bins precharge = {5'h11};
      bins precharge_all = {5'h12};
      bins device_reset = {5'h13};
      bins illegal_cmd = {5'h14};
      bins closed_bank = {5'h15};
      bins data_conflict = {5'h16};
      bins data_incomplete = {5'h17};
      bins unframed = {5'h18};
    }
    row_flag: coverpoint rpt_row_flag {
      bins unknown = {STIM_RES_UNKNOWN}; bins known = {STIM_RES_KNOWN};
    }
    outcome: coverpoint rpt_outcome {bins complete = {0}; bins abandoned = {1};}
    dir: coverpoint rpt_dir {bins read = {0}; bins write = {1};}
    row_flag_x_outcome: cross row_flag, outcome;
    row_flag_x_dir: cross row_flag, dir;
    burst_flag: coverpoint rpt_burst_flag {
      bins unknown = {STIM_RES_UNKNOWN};
      bins known = {STIM_RES_KNOWN};
      bins configured = {STIM_RES_CONFIG};
    }
    bank: coverpoint rpt_bank {
      bins first = {0}; bins middle = {[1 : TB_BANKS - 2]}; bins last = {TB_BANKS - 1};
    }
  endgroup

  covergroup cg_status;
    occupancy: coverpoint occ {
      bins empty = {0}; bins mid = {[1 : TB_PEND_DEPTH - 1]}; bins full = {TB_PEND_DEPTH};
    }
    illegal_cmd_pulse: coverpoint pulse[0] {bins pulsed = {1};}
    orphan_data_pulse: coverpoint pulse[1] {bins pulsed = {1};}
    overflow_pulse: coverpoint pulse[2] {bins pulsed = {1};}
    data_incomplete_pulse: coverpoint pulse[3] {bins pulsed = {1};}
    divergence_pulse: coverpoint pulse[4] {bins pulsed = {1};}
    mode_resolution: coverpoint mode_res {
      bins unknown = {STIM_RES_UNKNOWN};
      bins known = {STIM_RES_KNOWN};
      bins configured = {STIM_RES_CONFIG};
    }
    change_pending: coverpoint cfg_pending {bins waiting = {1};}
    data_incomplete_loaded_at_miss: coverpoint incomplete_at_miss {bins loaded = {1};}
    kept_slot_loaded_ahead_of_finish: coverpoint kept_ahead {bins loaded = {1};}
  endgroup

  covergroup cg_legality with function sample (int legality_row);
    legality: coverpoint legality_row {
      bins activate_open = {STIM_ROW_ACT_OPEN};
      bins activate_closed = {STIM_ROW_ACT_CLOSED};
      bins activate_unknown = {STIM_ROW_ACT_UNKNOWN};
      bins column_open = {STIM_ROW_COL_OPEN};
      bins column_unknown = {STIM_ROW_COL_UNKNOWN};
      bins column_closed = {STIM_ROW_COL_CLOSED};
      bins precharge = {STIM_ROW_PRE};
      bins precharge_live = {STIM_ROW_PRE_LIVE};
      bins precharge_all = {STIM_ROW_PREA};
      bins precharge_all_live = {STIM_ROW_PREA_LIVE};
      bins refresh_legal = {STIM_ROW_REF_LEGAL};
      bins refresh_open = {STIM_ROW_REF_OPEN};
      bins mode_write_open = {STIM_ROW_MRS_OPEN};
      bins mode_write_live = {STIM_ROW_MRS_LIVE};
      bins mode_write_reserved = {STIM_ROW_MRS_RESERVED};
      bins mode_write_mr0 = {STIM_ROW_MRS_MR0};
      bins mode_write_other = {STIM_ROW_MRS_OTHER};
      bins reserved_pattern = {STIM_ROW_RESERVED};
      bins deselect = {STIM_ROW_DESELECT};
      bins nop = {STIM_ROW_NOP};
      bins column_overflow = {STIM_ROW_COL_OVERFLOW};
      bins column_unframed = {STIM_ROW_COL_UNFRAMED};
      bins column_conflict = {STIM_ROW_COL_CONFLICT};
      bins column_live = {STIM_ROW_COL_LIVE};
      bins device_reset = {STIM_ROW_DEVICE_RESET};
    }
  endgroup

  function new(dcm_vif_t vif_h, dcm_ctrl_stim stim_h);
    vif = vif_h;
    stim = stim_h;
    cg_report = new();
    cg_status = new();
    cg_legality = new();
    prev_valid = 0;
    prev_ready = 0;
    kept_ahead_seen = 0;
  endfunction

  // Samples in the middle of each cycle, where every pin is settled: a report
  // counts once, in the cycle it is transferred.
  task run();
    forever begin
      @(negedge vif.clk);
      while (stim.view.legality_log.size() > 0)
      cg_legality.sample(stim.view.legality_log.pop_front());
      if (vif.rst_n !== 1'b1) begin
        prev_valid = 0;
        prev_ready = 0;
        continue;
      end
      incomplete_at_miss = vif.m_txn_valid === 1'b1 && (!prev_valid || prev_ready) &&
          vif.m_txn_outcome === 1'b1 && vif.m_txn_reason === STIM_R_DATA_INCOMPLETE &&
          vif.err_pulse[3] === 1'b1;
      prev_valid = vif.m_txn_valid === 1'b1;
      prev_ready = vif.m_txn_ready === 1'b1;
      kept_ahead = stim.view.kept_ahead_events != kept_ahead_seen;
      kept_ahead_seen = stim.view.kept_ahead_events;
      occ = int'(vif.occupancy);
      pulse = vif.err_pulse;
      mode_res = vif.mode_res;
      cfg_pending = vif.cfg_change_pending;
      cg_status.sample();
      if (vif.m_txn_valid === 1'b1 && vif.m_txn_ready === 1'b1) begin
        rpt_outcome = vif.m_txn_outcome;
        rpt_reason = vif.m_txn_reason;
        rpt_dir = vif.m_txn_dir;
        rpt_bank = int'(vif.m_txn_bank);
        rpt_row_flag = vif.m_txn_row_flag;
        rpt_burst_flag = vif.m_txn_burst_flag;
        cg_report.sample();
      end
    end
  endtask
endclass

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on VARHIDDEN */
