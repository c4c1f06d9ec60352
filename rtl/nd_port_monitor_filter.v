// Compare stage of one filter for the two commands and two data beats of a
// cycle. Filters without a data condition are decided at the command from the
// range summary of the burst, filters with one at each data beat, or at the AW
// from the early-write summary.

module nd_port_monitor_filter (
    cfg,
    dbg_en,
    sec_dbg_en,
    aw_valid,
    aw_range_any,
    aw_early_hit,
    aw_id,
    aw_prot,
    aw_match,
    ar_valid,
    ar_range_any,
    ar_id,
    ar_prot,
    ar_match,
    w_valid,
    w_addr,
    w_data,
    w_id,
    w_prot,
    w_match,
    w_data_match,
    r_valid,
    r_addr,
    r_data,
    r_id,
    r_prot,
    r_match
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines the whole block's constants, most unused here
  `include "nd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDSIGNAL */
  // action, threshold and trace bits belong to the event unit and encoder
  input wire [ND_FLT_W-1:0] cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire dbg_en;
  input wire sec_dbg_en;
  input wire aw_valid;
  input wire aw_range_any;
  input wire aw_early_hit;
  input wire [ND_ID_W-1:0] aw_id;
  input wire [ND_PROT_W-1:0] aw_prot;
  output wire aw_match;
  input wire ar_valid;
  input wire ar_range_any;
  input wire [ND_ID_W-1:0] ar_id;
  input wire [ND_PROT_W-1:0] ar_prot;
  output wire ar_match;
  input wire w_valid;
  input wire [ND_ADDR_W-1:0] w_addr;
  input wire [ND_DATA_W-1:0] w_data;
  input wire [ND_ID_W-1:0] w_id;
  input wire [ND_PROT_W-1:0] w_prot;
  output wire w_match;
  output wire w_data_match;
  input wire r_valid;
  input wire [ND_ADDR_W-1:0] r_addr;
  input wire [ND_DATA_W-1:0] r_data;
  input wire [ND_ID_W-1:0] r_id;
  input wire [ND_PROT_W-1:0] r_prot;
  output wire r_match;

  // fields
  wire flt_en = cfg[ND_FLT_EN];
  wire addr_en = cfg[ND_FLT_ADDR_EN];
  wire data_en = cfg[ND_FLT_DATA_EN];
  wire id_en = cfg[ND_FLT_ID_EN];
  wire dir_en = cfg[ND_FLT_DIR_EN];
  wire prot_en = cfg[ND_FLT_PROT_EN];
  wire dir_write = cfg[ND_FLT_DIR];
  wire [ND_PROT_W-1:0] prot_val = cfg[ND_FLT_PROT_VAL_LSB+:ND_PROT_W];
  wire [ND_PROT_W-1:0] prot_mask = cfg[ND_FLT_PROT_MASK_LSB+:ND_PROT_W];
  wire [ND_ID_W-1:0] id_val = cfg[ND_FLT_ID_VAL_LSB+:ND_ID_W];
  wire [ND_ID_W-1:0] id_mask = cfg[ND_FLT_ID_MASK_LSB+:ND_ID_W];
  wire [ND_ADDR_W-1:0] addr_lo = cfg[ND_FLT_ADDR_LO_LSB+:ND_ADDR_W];
  wire [ND_ADDR_W-1:0] addr_hi = cfg[ND_FLT_ADDR_HI_LSB+:ND_ADDR_W];
  wire [ND_DATA_W-1:0] data_val = cfg[ND_FLT_DATA_VAL_LSB+:ND_DATA_W];
  wire [ND_DATA_W-1:0] data_mask = cfg[ND_FLT_DATA_MASK_LSB+:ND_DATA_W];

  // address or data conditions never see a secure transaction without secure debug
  wire hides_secure = ~sec_dbg_en & (addr_en | data_en);
  wire active = dbg_en & flt_en;

  // transaction attributes
  wire aw_attr = active & (~id_en | (((aw_id ^ id_val) & id_mask) == {ND_ID_W{1'b0}}))
      & (~dir_en | dir_write) & (~prot_en | (((aw_prot ^ prot_val) & prot_mask) == {ND_PROT_W{1'b0}}))
      & ~(hides_secure & ~aw_prot[ND_PROT_NONSECURE_BIT]);
  wire ar_attr = active & (~id_en | (((ar_id ^ id_val) & id_mask) == {ND_ID_W{1'b0}}))
      & (~dir_en | ~dir_write) & (~prot_en | (((ar_prot ^ prot_val) & prot_mask) == {ND_PROT_W{1'b0}}))
      & ~(hides_secure & ~ar_prot[ND_PROT_NONSECURE_BIT]);
  wire w_attr = active & (~id_en | (((w_id ^ id_val) & id_mask) == {ND_ID_W{1'b0}}))
      & (~dir_en | dir_write) & (~prot_en | (((w_prot ^ prot_val) & prot_mask) == {ND_PROT_W{1'b0}}))
      & ~(hides_secure & ~w_prot[ND_PROT_NONSECURE_BIT]);
  wire r_attr = active & (~id_en | (((r_id ^ id_val) & id_mask) == {ND_ID_W{1'b0}}))
      & (~dir_en | ~dir_write) & (~prot_en | (((r_prot ^ prot_val) & prot_mask) == {ND_PROT_W{1'b0}}))
      & ~(hides_secure & ~r_prot[ND_PROT_NONSECURE_BIT]);

  // beat address and data
  assign w_data_match = (((w_data ^ data_val) & data_mask) == {ND_DATA_W{1'b0}});
  wire r_data_match = (((r_data ^ data_val) & data_mask) == {ND_DATA_W{1'b0}});
  wire w_addr_match = (w_addr >= addr_lo) & (w_addr <= addr_hi);
  wire r_addr_match = (r_addr >= addr_lo) & (r_addr <= addr_hi);

  // commands
  assign aw_match = aw_valid & aw_attr & (data_en ? aw_early_hit : (~addr_en | aw_range_any));
  assign ar_match = ar_valid & ar_attr & ~data_en & (~addr_en | ar_range_any);

  // data beats
  assign w_match  = w_valid & w_attr & data_en & (~addr_en | w_addr_match) & w_data_match;
  assign r_match  = r_valid & r_attr & data_en & (~addr_en | r_addr_match) & r_data_match;

endmodule
