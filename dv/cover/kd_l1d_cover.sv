// ============================================================================
// kd_l1d_cover.sv
// Cover points of the L1 data cache
// ============================================================================

module kd_l1d_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic fill_start_i,
  input logic fill_current_i,
  input logic fill_err_i,
  input logic join_i,
  input logic join_full_i,
  input logic no_alloc_i,
  input logic inval_i,
  input logic misses_i
);

  // --------------------------------------------------------------------------
  // Fills and misses
  // --------------------------------------------------------------------------

  fill_after_acquire :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_start_i && !fill_current_i && !fill_err_i);
  fill_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_start_i && fill_err_i);
  join_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) join_i);
  join_list_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) join_full_i);
  read_without_mshr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) no_alloc_i);
  clear_with_misses :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inval_i && misses_i);
  reset_with_misses :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(misses_i));

endmodule

bind kd_l1d kd_l1d_cover u_cover (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .fill_start_i  (fill_start),
  .fill_current_i(fill_current),
  .fill_err_i    (fill_err),
  .join_i        (s1_join),
  .join_full_i   (s1_miss && mshr_open_hit && mshr_open_full),
  .no_alloc_i    (s1_no_alloc),
  .inval_i       (inval_valid_i && inval_ready_o),
  .misses_i      (!mshr_free_valid || epoch_busy)
);
