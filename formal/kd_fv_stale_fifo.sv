// ============================================================================
// kd_fv_stale_fifo.sv
// Ghost FIFO of stale bits beside a design queue
// ============================================================================

module kd_fv_stale_fifo #(
  parameter int unsigned DEPTH = 4
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic push_i,
  input  logic push_stale_i,
  input  logic pop_i,
  input  logic mark_all_i,
  output logic head_stale_o
);

  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [PtrWidth-1:0] ptr_t;

  localparam ptr_t LastSlot = ptr_t'(DEPTH - 1);

  logic [DEPTH-1:0] stale_q;
  ptr_t             write_ptr_q;
  ptr_t             read_ptr_q;

  // Pointers follow the design queue, which is kept from overflow by its own
  // ready, so no count is needed here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
      end
    end
  end

  // An acquire ages every entry, the one pushed in the same cycle included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      if (mark_all_i) begin
        stale_q <= '1;
      end else if (push_i) begin
        stale_q[write_ptr_q] <= push_stale_i;
      end
    end
  end

  assign head_stale_o = stale_q[read_ptr_q];

endmodule
