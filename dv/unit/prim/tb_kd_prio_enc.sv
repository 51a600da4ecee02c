// ============================================================================
// tb_kd_prio_enc.sv
// Random test of kd_prio_enc at three widths
// ============================================================================

module tb_kd_prio_enc;

  localparam int unsigned Vectors = 20000;

  logic        [ 0:0] req_one;
  logic        [ 0:0] idx_one;
  logic               valid_one;
  logic        [ 6:0] req_seven;
  logic        [ 2:0] idx_seven;
  logic               valid_seven;
  logic        [47:0] req_wide;
  logic        [ 5:0] idx_wide;
  logic               valid_wide;
  logic        [15:0] req_high;
  int unsigned        errors;

  kd_prio_enc #(
    .N(1)
  ) u_one (
    .req_i  (req_one),
    .idx_o  (idx_one),
    .valid_o(valid_one)
  );

  kd_prio_enc #(
    .N(7)
  ) u_seven (
    .req_i  (req_seven),
    .idx_o  (idx_seven),
    .valid_o(valid_seven)
  );

  kd_prio_enc #(
    .N(48)
  ) u_wide (
    .req_i  (req_wide),
    .idx_o  (idx_wide),
    .valid_o(valid_wide)
  );

  function automatic int lowest_set(logic [63:0] vector, int unsigned width);
    for (int unsigned i = 0; i < width; i++) begin
      if (vector[i]) begin
        return int'(i);
      end
    end
    return -1;
  endfunction

  task automatic compare(input string name, input logic [63:0] vector, input int unsigned width,
                         input int unsigned index, input logic valid);
    int expected;
    expected = lowest_set(vector, width);
    if (valid != (expected >= 0) || (expected >= 0 && index != 32'(expected))) begin
      errors++;
      $error("%s: request %h gave %0d valid %b, model %0d", name, vector, index, valid, expected);
    end
  endtask

  // Sparse vectors as well as dense ones, so high indices win often
  function automatic logic [63:0] random_vector();
    logic [63:0] vector;
    vector = {$urandom, $urandom};
    for (int unsigned pass = 0; pass < $urandom_range(0, 6); pass++) begin
      vector &= {$urandom, $urandom};
    end
    return vector;
  endfunction

  initial begin
    logic [63:0] vector;

    errors = 0;
    for (int unsigned count = 0; count < Vectors; count++) begin
      vector    = random_vector();
      req_one   = vector[0:0];
      req_seven = vector[6:0];
      req_wide  = vector[47:0];
      req_high  = vector[63:48];
      #1;
      compare("N=1", {63'b0, req_one}, 1, 32'(idx_one), valid_one);
      compare("N=7", {57'b0, req_seven}, 7, 32'(idx_seven), valid_seven);
      compare("N=48", {req_high, req_wide}, 48, 32'(idx_wide), valid_wide);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
