// ============================================================================
// kd_csr_cover.sv
// Cover points of the register block commands
// ============================================================================

module kd_csr_cover (
  input logic clk_i,
  input logic rst_ni,
  input logic flush_req_i,
  input logic inval_req_i,
  input logic flush_busy_i,
  input logic inval_busy_i,
  input logic command_write_i,
  input logic irq_i
);

  flush_command :
  cover property (@(posedge clk_i) disable iff (!rst_ni) flush_req_i);
  inval_command :
  cover property (@(posedge clk_i) disable iff (!rst_ni) inval_req_i);
  command_while_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      command_write_i && (flush_busy_i || inval_busy_i));
  interrupt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_i);
  reset_in_command :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(flush_busy_i || inval_busy_i));

endmodule

bind kd_csr kd_csr_cover u_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .flush_req_i    (flush_req_o),
  .inval_req_i    (inval_req_o),
  .flush_busy_i   (flush_busy_q),
  .inval_busy_i   (inval_busy_q),
  .command_write_i(write_access && (apb_i.paddr == CSR_CTRL)),
  .irq_i          (irq_o)
);
