// ============================================================================
// tb_kd_rr_arb.sv
// Random test of kd_rr_arb against a pointer model
// ============================================================================

module tb_kd_rr_arb #(
  parameter int unsigned N = 4
);

  localparam int unsigned Cycles = 20000;
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1;

  logic                       clk_i;
  logic                       rst_ni;
  logic        [       N-1:0] req_i;
  logic                       advance_i;
  logic        [       N-1:0] gnt_o;
  logic        [IdxWidth-1:0] gnt_idx_o;
  logic                       gnt_valid_o;

  int unsigned                errors;
  int unsigned                pointer;
  int unsigned                grants      [N];

  kd_rr_arb #(
    .N(N)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .advance_i  (advance_i),
    .gnt_o      (gnt_o),
    .gnt_idx_o  (gnt_idx_o),
    .gnt_valid_o(gnt_valid_o)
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

  // First requester at or after the pointer, wrapping
  function automatic int model_grant(logic [N-1:0] requests, int unsigned start);
    for (int unsigned offset = 0; offset < N; offset++) begin
      if (requests[(start+offset)%N]) begin
        return int'((start + offset) % N);
      end
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus and model
  // --------------------------------------------------------------------------

  initial begin
    int unsigned request_rate;
    int          expected;

    errors    = 0;
    pointer   = 0;
    rst_ni    = 1'b0;
    req_i     = '0;
    advance_i = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      grants[i] = 0;
    end
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      if (cycle % 400 == 0) begin
        request_rate = $urandom_range(5, 100);
      end

      // Reset in mid-traffic returns the priority to requester 0
      if (cycle == Cycles / 2) begin
        rst_ni  = 1'b0;
        pointer = 0;
        @(negedge clk_i);
        rst_ni = 1'b1;
      end

      for (int unsigned i = 0; i < N; i++) begin
        req_i[i] = ($urandom_range(1, 100) <= request_rate);
      end
      advance_i = ($urandom_range(1, 100) <= 75);
      #1;

      expected = model_grant(req_i, pointer);
      check(gnt_valid_o == (expected >= 0), "gnt_valid_o disagrees with requests");
      if (expected >= 0) begin
        check(gnt_o == N'(1) << expected, $sformatf(
              "grant %b, model %0d, requests %b", gnt_o, expected, req_i));
        check(32'(gnt_idx_o) == expected, $sformatf("index %0d, model %0d", gnt_idx_o, expected));
        if (advance_i) begin
          grants[expected]++;
          pointer = (32'(expected) + 1) % N;
        end
      end else begin
        check(gnt_o == '0, "grant without request");
      end
    end

    for (int unsigned i = 0; i < N; i++) begin
      check(grants[i] > Cycles / (4 * N), $sformatf("requester %0d granted %0d times", i, grants[i]
            ));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
