// Types shared by the bench classes: one cycle of inputs, one cycle of
// outputs, command kinds and rule codes as the specification numbers them.

typedef virtual dcs_tb_if #(
    .BANKS(TB_BANKS),
    .ROW_W(TB_ROW_W),
    .TS_W(TB_TS_W),
    .CNT_W(TB_CNT_W),
    .FIG_W(TB_FIG_W),
    .VIOL_DEPTH(TB_VIOL_DEPTH)
) dcs_vif_t;

// Command kinds (the code shown on m_viol_kind).
typedef enum int {
  K_DESELECT = 0,
  K_NOP      = 1,
  K_ACT      = 2,
  K_RD       = 3,
  K_WR       = 4,
  K_PRE      = 5,
  K_PREA     = 6,
  K_REF      = 7,
  K_MRW      = 8,
  K_RSVD     = 9
} dcs_kind_e;

// Rule codes: bit of every rule mask, slot of every figure, error class.
typedef enum int {
  R_RCD = 0,
  R_RP  = 1,
  R_RAS = 2,
  R_RC  = 3,
  R_RRD = 4,
  R_FAW = 5,
  R_CCD = 6,
  R_RTW = 7,
  R_WTR = 8,
  R_WR  = 9,
  R_RTP = 10,
  R_RFC = 11,
  R_MRD = 12,
  R_MOD = 13,
  R_XPR = 14
} dcs_rule_e;

localparam int CLASS_OVERFLOW_TB = 15;

typedef int unsigned dcs_figs_t[TB_RULES];

// Inputs of one cycle, as the design samples them at the edge that ends it.
typedef struct {
  logic                   rst_n;
  logic                   ddr_reset_n;
  logic                   cs_n;
  logic                   ras_n;
  logic                   cas_n;
  logic                   we_n;
  logic [TB_BA_W-1:0]     ba;
  logic [TB_ROW_W-1:0]    addr;
  logic                   cfg_apply;
  logic [14:0]            cfg_rule_en;
  logic [15*TB_FIG_W-1:0] cfg_figures;
  logic                   clear_sticky;
  logic                   m_viol_ready;
} dcs_in_t;

// Outputs of one cycle.
typedef struct {
  logic                   m_viol_valid;
  logic [14:0]            m_viol_rules;
  logic [3:0]             m_viol_kind;
  logic [TB_BA_W-1:0]     m_viol_bank;
  logic [TB_FIG_W-1:0]    m_viol_spacing;
  logic [TB_TS_W-1:0]     m_viol_ts;
  logic [TB_OCC_W-1:0]    viol_occupancy;
  logic [15:0]            err_pulse;
  logic [15:0]            err_sticky;
  logic [16*TB_CNT_W-1:0] err_count;
  logic [TB_CNT_W-1:0]    cmd_count;
  logic                   first_err_valid;
  logic [3:0]             first_err_class;
  logic [TB_BA_W-1:0]     first_err_bank;
  logic [TB_FIG_W-1:0]    first_err_spacing;
  logic [TB_TS_W-1:0]     first_err_ts;
  logic [15*TB_FIG_W-1:0] min_spacing;
  logic                   cfg_applied;
  logic [14:0]            cfg_err;
} dcs_out_t;

function automatic string dcs_rule_name(int rule);
  case (rule)
    R_RCD: return "RCD";
    R_RP: return "RP";
    R_RAS: return "RAS";
    R_RC: return "RC";
    R_RRD: return "RRD";
    R_FAW: return "FAW";
    R_CCD: return "CCD";
    R_RTW: return "RTW";
    R_WTR: return "WTR";
    R_WR: return "WR";
    R_RTP: return "RTP";
    R_RFC: return "RFC";
    R_MRD: return "MRD";
    R_MOD: return "MOD";
    R_XPR: return "XPR";
    default: return "OVERFLOW";
  endcase
endfunction

function automatic bit dcs_is_cmd(int kind);
  return kind != K_DESELECT && kind != K_NOP;
endfunction
