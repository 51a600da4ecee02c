// ============================================================================
// tb_kd_fifo.sv
// Random test of kd_fifo against a queue model
// ============================================================================

module tb_kd_fifo #(
  parameter int unsigned DEPTH = 2
);

  localparam int unsigned Cycles = 20000;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [7:0]  tag;
    logic [31:0] value;
  } item_t;

  logic                         clk_i;
  logic                         rst_ni;
  logic                         in_valid_i;
  logic                         in_ready_o;
  item_t                        in_data_i;
  logic                         out_valid_o;
  logic                         out_ready_i;
  item_t                        out_data_o;
  logic        [CountWidth-1:0] count_o;

  item_t                        expected    [$];
  int unsigned                  errors;
  int unsigned                  pushes;
  int unsigned                  pops;
  int unsigned                  full_cycles;

  kd_fifo #(
    .T    (item_t),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o),
    .count_o    (count_o)
  );

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus and model
  // --------------------------------------------------------------------------

  initial begin
    int unsigned in_rate;
    int unsigned out_rate;
    int unsigned reset_cycle;

    errors      = 0;
    pushes      = 0;
    pops        = 0;
    full_cycles = 0;
    rst_ni      = 1'b0;
    in_valid_i  = 1'b0;
    out_ready_i = 1'b0;
    in_data_i   = '0;
    reset_cycle = Cycles / 2 + $urandom_range(0, 100);
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Change the traffic mix every 500 cycles
      if (cycle % 500 == 0) begin
        in_rate  = $urandom_range(10, 100);
        out_rate = $urandom_range(10, 100);
      end

      // Reset in mid-traffic, between two edges
      if (cycle == reset_cycle) begin
        #2 rst_ni = 1'b0;
        expected.delete();
        #1;
        check(!out_valid_o && count_o == '0, "FIFO not empty in reset");
        @(negedge clk_i);
        rst_ni = 1'b1;
      end

      // Hold valid and data until accepted
      if (!in_valid_i || in_ready_o) begin
        in_valid_i = ($urandom_range(1, 100) <= in_rate);
        in_data_i  = '{tag: 8'($urandom), value: $urandom};
      end
      out_ready_i = ($urandom_range(1, 100) <= out_rate);
      #1;

      check(count_o == CountWidth'(expected.size()), $sformatf(
            "count %0d, model %0d", count_o, expected.size()));
      check(in_ready_o == (expected.size() < DEPTH), "in_ready_o disagrees with occupancy");
      check(out_valid_o == (expected.size() > 0), "out_valid_o disagrees with occupancy");
      if (out_valid_o && expected.size() > 0) begin
        check(out_data_o == expected[0], $sformatf("head %h, model %h", out_data_o, expected[0]));
      end
      if (expected.size() == DEPTH) begin
        full_cycles++;
      end

      if (out_valid_o && out_ready_i) begin
        void'(expected.pop_front());
        pops++;
      end
      if (in_valid_i && in_ready_o) begin
        expected.push_back(in_data_i);
        pushes++;
      end
    end

    check(pops > Cycles / 10, "too little traffic");
    check(full_cycles > 0, "FIFO never filled");
    $display("DEPTH %0d: %0d pushes, %0d pops, %0d full cycles", DEPTH, pushes, pops, full_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
