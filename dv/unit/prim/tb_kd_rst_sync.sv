// ============================================================================
// tb_kd_rst_sync.sv
// Reset synchronizer assertion and release timing
// ============================================================================

module tb_kd_rst_sync;

  localparam int unsigned Pulses = 200;

  logic        clk_i;
  logic        rst_ni;
  logic        rst_no;
  int unsigned errors;

  kd_rst_sync u_dut (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_no)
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
  // Random pulses off the clock edges
  // --------------------------------------------------------------------------

  initial begin
    errors = 0;
    rst_ni = 1'b0;
    #23;

    for (int unsigned pulse = 0; pulse < Pulses; pulse++) begin
      // Release between edges, then expect two rising edges of delay
      @(posedge clk_i);
      #($urandom_range(1, 9));
      rst_ni = 1'b1;
      @(posedge clk_i);
      #1 check(rst_no == 1'b0, "released after one edge");
      @(posedge clk_i);
      #1 check(rst_no == 1'b1, "not released after two edges");

      repeat ($urandom_range(0, 5)) @(posedge clk_i);
      #($urandom_range(1, 8));
      rst_ni = 1'b0;
      #1 check(rst_no == 1'b0, "assertion not asynchronous");

      // A short pulse may fall within one clock period
      if ($urandom_range(0, 1) == 1) begin
        #($urandom_range(1, 3));
        rst_ni = 1'b1;
        #1 check(rst_no == 1'b0, "released without a clock edge");
        #($urandom_range(1, 3));
        rst_ni = 1'b0;
      end
      #($urandom_range(1, 30));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
