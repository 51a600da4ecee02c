// ============================================================================
// tb_kd_credit.sv
// Random test of kd_credit against a counter model
// ============================================================================

module tb_kd_credit #(
  parameter int unsigned MAX = 16
);

  localparam int unsigned Cycles = 20000;
  localparam int unsigned CountWidth = $clog2(MAX + 1);

  logic                         clk_i;
  logic                         rst_ni;
  logic                         take_i;
  logic                         return_i;
  logic                         avail_o;
  logic        [CountWidth-1:0] count_o;

  int unsigned                  errors;
  int unsigned                  credits;
  int unsigned                  returns_due;
  int unsigned                  takes;
  int unsigned                  empty_cycles;

  kd_credit #(
    .MAX(MAX)
  ) u_dut (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .take_i  (take_i),
    .return_i(return_i),
    .avail_o (avail_o),
    .count_o (count_o)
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

  // The receiver holds MAX - credits entries and returns them at random. After
  // reset it owes all MAX credits.
  initial begin
    int unsigned take_rate;
    int unsigned return_rate;

    errors       = 0;
    takes        = 0;
    empty_cycles = 0;
    credits      = 0;
    returns_due  = MAX;
    rst_ni       = 1'b0;
    take_i       = 1'b0;
    return_i     = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      if (cycle % 300 == 0) begin
        take_rate   = $urandom_range(10, 100);
        return_rate = $urandom_range(10, 100);
      end

      if (cycle == Cycles / 2) begin
        rst_ni      = 1'b0;
        credits     = 0;
        returns_due = MAX;
        @(negedge clk_i);
        rst_ni = 1'b1;
      end

      take_i   = avail_o && ($urandom_range(1, 100) <= take_rate);
      return_i = (returns_due > 0) && ($urandom_range(1, 100) <= return_rate);
      #1;

      check(32'(count_o) == credits, $sformatf("count %0d, model %0d", count_o, credits));
      check(avail_o == (credits > 0), "avail_o disagrees with count");
      if (credits == 0) begin
        empty_cycles++;
      end

      if (take_i) begin
        credits--;
        returns_due++;
        takes++;
      end
      if (return_i) begin
        credits++;
        returns_due--;
      end
    end

    check(takes > Cycles / 10, "too few credits taken");
    check(empty_cycles > 0, "credits never ran out");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
