// ============================================================================
// kd_top.sv
// Kaduna-L2 cache hierarchy top level
// ============================================================================

`include "kd_assert.svh"

module kd_top
  import kd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Core ports
  input  logic         core_req_valid_i[CORES],
  output logic         core_req_ready_o[CORES],
  input  kd_core_req_t core_req_i      [CORES],
  output logic         core_rsp_valid_o[CORES],
  output kd_core_rsp_t core_rsp_o      [CORES],

  // AXI4 masters
  output logic       axi_aw_valid_o[SLICES],
  input  logic       axi_aw_ready_i[SLICES],
  output kd_axi_aw_t axi_aw_o      [SLICES],
  output logic       axi_w_valid_o [SLICES],
  input  logic       axi_w_ready_i [SLICES],
  output kd_axi_w_t  axi_w_o       [SLICES],
  input  logic       axi_b_valid_i [SLICES],
  output logic       axi_b_ready_o [SLICES],
  input  kd_axi_b_t  axi_b_i       [SLICES],
  output logic       axi_ar_valid_o[SLICES],
  input  logic       axi_ar_ready_i[SLICES],
  output kd_axi_ar_t axi_ar_o      [SLICES],
  input  logic       axi_r_valid_i [SLICES],
  output logic       axi_r_ready_o [SLICES],
  input  kd_axi_r_t  axi_r_i       [SLICES],

  // Far-atomic channels
  output logic        far_req_valid_o[SLICES],
  input  logic        far_req_ready_i[SLICES],
  output kd_far_req_t far_req_o      [SLICES],
  input  logic        far_rsp_valid_i[SLICES],
  output logic        far_rsp_ready_o[SLICES],
  input  kd_far_rsp_t far_rsp_i      [SLICES],

  // Registers
  input  kd_apb_req_t apb_i,
  output kd_apb_rsp_t apb_o,
  output logic        irq_o
);

  logic                  rst_n;
  logic                  init_done_q;
  logic                  all_init_done;

  // Core groups to crossbar
  logic                  xreq_valid        [ CORES];
  logic                  xreq_ready        [ CORES];
  kd_xreq_t              xreq              [ CORES];
  logic                  xrsp_valid        [ CORES];
  kd_xrsp_t              xrsp              [ CORES];
  logic                  xrsp_credit       [ CORES];
  logic                  rel_done          [ CORES];
  logic           [31:0] rel_cycles        [ CORES];

  // Crossbar to slices
  logic                  slice_req_valid   [SLICES];
  kd_xreq_t              slice_req         [SLICES];
  logic                  slice_req_credit  [SLICES];
  logic                  slice_rsp_valid   [SLICES];
  logic                  slice_rsp_ready   [SLICES];
  kd_xrsp_t              slice_rsp         [SLICES];

  // Slices to registers
  logic                  init_done         [SLICES];
  logic                  walk_busy         [SLICES];
  logic                  stat_hit          [SLICES];
  logic                  stat_miss         [SLICES];
  logic                  stat_wb           [SLICES];
  logic                  stat_advance      [SLICES];
  logic                  err_valid         [SLICES];
  kd_err_e               err_kind          [SLICES];
  paddr_t                err_addr          [SLICES];
  journal_count_t        journal_limit;
  journal_count_t        journal_watermark;
  logic                  flush_req;
  logic                  inval_req;
  logic                  inval_all;

  // --------------------------------------------------------------------------
  // Reset and start-up
  // --------------------------------------------------------------------------

  kd_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  always_comb begin
    all_init_done = 1'b1;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      all_init_done = all_init_done && init_done[slice];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= all_init_done;
    end
  end

  // --------------------------------------------------------------------------
  // Core groups
  // --------------------------------------------------------------------------

  for (genvar core = 0; core < CORES; core++) begin : g_core
    kd_core_group #(
      .CORE_ID(core)
    ) u_core_group (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .enable_i        (init_done_q),
      .inval_all_i     (inval_all),
      .core_req_valid_i(core_req_valid_i[core]),
      .core_req_ready_o(core_req_ready_o[core]),
      .core_req_i      (core_req_i[core]),
      .core_rsp_valid_o(core_rsp_valid_o[core]),
      .core_rsp_o      (core_rsp_o[core]),
      .xreq_valid_o    (xreq_valid[core]),
      .xreq_ready_i    (xreq_ready[core]),
      .xreq_o          (xreq[core]),
      .xrsp_valid_i    (xrsp_valid[core]),
      .xrsp_i          (xrsp[core]),
      .xrsp_credit_o   (xrsp_credit[core]),
      .rel_done_o      (rel_done[core]),
      .rel_cycles_o    (rel_cycles[core])
    );
  end

  // --------------------------------------------------------------------------
  // Crossbar
  // --------------------------------------------------------------------------

  kd_xbar u_xbar (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .req_valid_i     (xreq_valid),
    .req_ready_o     (xreq_ready),
    .req_i           (xreq),
    .slv_req_valid_o (slice_req_valid),
    .slv_req_o       (slice_req),
    .slv_req_credit_i(slice_req_credit),
    .slv_rsp_valid_i (slice_rsp_valid),
    .slv_rsp_ready_o (slice_rsp_ready),
    .slv_rsp_i       (slice_rsp),
    .rsp_valid_o     (xrsp_valid),
    .rsp_o           (xrsp),
    .rsp_credit_i    (xrsp_credit)
  );

  // --------------------------------------------------------------------------
  // L2 slices
  // --------------------------------------------------------------------------

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    kd_l2slice u_slice (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .slice_id_i         (slice_id_t'(slice)),
      .req_valid_i        (slice_req_valid[slice]),
      .req_i              (slice_req[slice]),
      .req_credit_o       (slice_req_credit[slice]),
      .rsp_valid_o        (slice_rsp_valid[slice]),
      .rsp_ready_i        (slice_rsp_ready[slice]),
      .rsp_o              (slice_rsp[slice]),
      .m_axi_aw_valid_o   (axi_aw_valid_o[slice]),
      .m_axi_aw_ready_i   (axi_aw_ready_i[slice]),
      .m_axi_aw_o         (axi_aw_o[slice]),
      .m_axi_w_valid_o    (axi_w_valid_o[slice]),
      .m_axi_w_ready_i    (axi_w_ready_i[slice]),
      .m_axi_w_o          (axi_w_o[slice]),
      .m_axi_b_valid_i    (axi_b_valid_i[slice]),
      .m_axi_b_ready_o    (axi_b_ready_o[slice]),
      .m_axi_b_i          (axi_b_i[slice]),
      .m_axi_ar_valid_o   (axi_ar_valid_o[slice]),
      .m_axi_ar_ready_i   (axi_ar_ready_i[slice]),
      .m_axi_ar_o         (axi_ar_o[slice]),
      .m_axi_r_valid_i    (axi_r_valid_i[slice]),
      .m_axi_r_ready_o    (axi_r_ready_o[slice]),
      .m_axi_r_i          (axi_r_i[slice]),
      .far_req_valid_o    (far_req_valid_o[slice]),
      .far_req_ready_i    (far_req_ready_i[slice]),
      .far_req_o          (far_req_o[slice]),
      .far_rsp_valid_i    (far_rsp_valid_i[slice]),
      .far_rsp_ready_o    (far_rsp_ready_o[slice]),
      .far_rsp_i          (far_rsp_i[slice]),
      .init_done_o        (init_done[slice]),
      .journal_limit_i    (journal_limit),
      .journal_watermark_i(journal_watermark),
      .flush_req_i        (flush_req),
      .inval_req_i        (inval_req),
      .walk_busy_o        (walk_busy[slice]),
      .stat_hit_o         (stat_hit[slice]),
      .stat_miss_o        (stat_miss[slice]),
      .stat_wb_o          (stat_wb[slice]),
      .stat_advance_o     (stat_advance[slice]),
      .err_valid_o        (err_valid[slice]),
      .err_kind_o         (err_kind[slice]),
      .err_addr_o         (err_addr[slice])
    );
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  kd_csr u_csr (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .apb_i              (apb_i),
    .apb_o              (apb_o),
    .irq_o              (irq_o),
    .init_done_i        (init_done_q),
    .journal_limit_o    (journal_limit),
    .journal_watermark_o(journal_watermark),
    .flush_req_o        (flush_req),
    .inval_req_o        (inval_req),
    .walk_busy_i        (walk_busy),
    .inval_all_o        (inval_all),
    .stat_hit_i         (stat_hit),
    .stat_miss_i        (stat_miss),
    .stat_wb_i          (stat_wb),
    .stat_advance_i     (stat_advance),
    .err_valid_i        (err_valid),
    .err_kind_i         (err_kind),
    .err_addr_i         (err_addr),
    .rel_done_i         (rel_done),
    .rel_cycles_i       (rel_cycles)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Checked on the internal reset, which ends two cycles after rst_ni
  `KD_ASSERT_CLK(InitStays_A, init_done_q |=> init_done_q, clk_i, rst_n)

  for (genvar core = 0; core < CORES; core++) begin : g_core_check
    `KD_ASSERT_CLK(StartupHoldsCore_A, !init_done_q |-> !core_req_ready_o[core], clk_i, rst_n)
  end

endmodule
