// ============================================================================
// kd_journal_cover.sv
// Cover points of the dirty-line journal and release passes
// ============================================================================

module kd_journal_cover
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic start_i,
  input logic start_walk_i,
  input logic release_waiting_i,
  input logic releases_several_i,
  input logic overflow_i,
  input logic watermark_i,
  input logic flush_wait_i,
  input logic inval_wait_i,
  input logic finish_i,
  input logic pass_busy_i,
  input logic walk_i,
  input logic release_i,
  input logic append_drop_i,
  input logic ack_i,
  input logic ack_err_i
);

  // A pass that only the watermark started, kept until it finishes
  logic watermark_pass_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watermark_pass_q <= 1'b0;
    end else if (start_i) begin
      watermark_pass_q <= watermark_i && !release_waiting_i && !flush_wait_i && !inval_wait_i;
    end else if (finish_i) begin
      watermark_pass_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Releases
  // --------------------------------------------------------------------------

  release_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && release_waiting_i && !start_walk_i);
  release_overflowed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && release_waiting_i && overflow_i);
  releases_share_pass :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && releases_several_i);
  release_during_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) release_i && pass_busy_i && walk_i);
  release_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ack_i && ack_err_i);

  // --------------------------------------------------------------------------
  // Watermark, overflow and commands
  // --------------------------------------------------------------------------

  watermark_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && watermark_i && !release_waiting_i && !flush_wait_i && !inval_wait_i);
  watermark_beside_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watermark_pass_q && release_i);
  journal_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) append_drop_i);
  flush_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && flush_wait_i && !inval_wait_i);
  inval_walk :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_i && inval_wait_i);
  flush_beside_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && flush_wait_i && release_waiting_i);
  reset_in_pass :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(pass_busy_i && !walk_i));
  reset_in_walk :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(pass_busy_i && walk_i));

endmodule

bind kd_journal kd_journal_cover u_cover (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .start_i           (start),
  .start_walk_i      (start_walk),
  .release_waiting_i (wait_q != '0),
  .releases_several_i(!$onehot0(wait_q)),
  .overflow_i        (overflow_q),
  .watermark_i       (watermark_hit),
  .flush_wait_i      (flush_wait_q),
  .inval_wait_i      (inval_wait_q),
  .finish_i          (finish),
  .pass_busy_i       (state_q != PASS_IDLE),
  .walk_i            (walk_q),
  .release_i         (release_valid_i),
  .append_drop_i     (append_drop),
  .ack_i             (ack_valid_o && ack_ready_i),
  .ack_err_i         (ack_o.err)
);
