// ============================================================================
// kd_evict_cover.sv
// Cover points of the write-back buffer
// ============================================================================

module kd_evict_cover
  import kd_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic combine_i,
  input logic behind_issued_i,
  input logic all_busy_i,
  input logic forward_i,
  input logic forward_ok_i,
  input logic write_error_i,
  input logic epoch_adv_i,
  input logic busy_i
);

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  combine :
  cover property (@(posedge clk_i) disable iff (!rst_ni) combine_i);
  second_writeback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) behind_issued_i);
  all_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) all_busy_i);

  // --------------------------------------------------------------------------
  // Forwards, errors, epoch and reset
  // --------------------------------------------------------------------------

  forward :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_i && forward_ok_i);
  forward_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) forward_i && !forward_ok_i);
  write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_error_i);
  advance_while_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) epoch_adv_i && busy_i);
  reset_with_entries :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(busy_i));

endmodule

bind kd_evict kd_evict_cover u_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .combine_i      (combine),
  .behind_issued_i(place && ((alloc_match & issued_q) != '0)),
  .all_busy_i     (busy_q == '1),
  .forward_i      (fwd_rsp_valid_o),
  .forward_ok_i   (fwd_rsp_ok_o),
  .write_error_i  (wr_rsp_valid_i && wr_rsp_i.err),
  .epoch_adv_i    (epoch_adv_i),
  .busy_i         (busy_q != '0)
);
