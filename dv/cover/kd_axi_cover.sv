// ============================================================================
// kd_axi_cover.sv
// Cover points of the AXI4 master port
// ============================================================================

module kd_axi_cover
  import kd_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       r_take_i,
  input logic       r_last_i,
  input logic [1:0] r_resp_i,
  input logic       b_take_i,
  input logic [1:0] b_resp_i,
  input logic       aw_one_beat_i,
  input logic       writes_out_i,
  input logic       reads_out_i
);

  // --------------------------------------------------------------------------
  // Error responses, EXOKAY (1), SLVERR (2) and DECERR (3)
  // --------------------------------------------------------------------------

  read_beat0_exokay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take_i && !r_last_i && r_resp_i == 2'd1);
  read_beat0_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take_i && !r_last_i && r_resp_i == 2'd2);
  read_beat0_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take_i && !r_last_i && r_resp_i == 2'd3);
  read_beat1_exokay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take_i && r_last_i && r_resp_i == 2'd1);
  read_beat1_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take_i && r_last_i && r_resp_i == 2'd2);
  read_beat1_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_take_i && r_last_i && r_resp_i == 2'd3);
  write_exokay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_take_i && b_resp_i == 2'd1);
  write_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_take_i && b_resp_i == 2'd2);
  write_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_take_i && b_resp_i == 2'd3);

  // --------------------------------------------------------------------------
  // Bursts and reset
  // --------------------------------------------------------------------------

  write_one_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aw_one_beat_i);
  reset_with_writes :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(writes_out_i));
  reset_with_reads :
  cover property (@(posedge clk_i) !rst_ni && $past(rst_ni) && $past(reads_out_i));

endmodule

bind kd_axi kd_axi_cover u_cover (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .r_take_i     (m_axi_r_valid_i && m_axi_r_ready_o),
  .r_last_i     (m_axi_r_i.last),
  .r_resp_i     (m_axi_r_i.resp),
  .b_take_i     (m_axi_b_valid_i && m_axi_b_ready_o),
  .b_resp_i     (m_axi_b_i.resp),
  .aw_one_beat_i(m_axi_aw_valid_o && m_axi_aw_ready_i && m_axi_aw_o.len == '0),
  .writes_out_i (wr_pending_q != '0),
  .reads_out_i  (rd_pending_q != '0)
);
