// ============================================================================
// tb_ram_1r1w_lane.sv
// Random traffic and checking for one kd_ram_1r1w shape
// ============================================================================

module tb_ram_1r1w_lane #(
  parameter int unsigned WIDTH         = 32,
  parameter int unsigned DEPTH         = 64,
  parameter int unsigned CYCLES        = 20000,
  parameter bit          WRITE_ON_FALL = 1'b0
) (
  input  logic        clk_i,
  output int unsigned errors_o,
  output int unsigned checks_o,
  output logic        done_o
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    WIDTH-1:0] rdata;
  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    WIDTH-1:0] wdata;

  logic [    WIDTH-1:0] model          [int unsigned];
  logic [    WIDTH-1:0] expected_rdata;
  bit                   have_expected;

  kd_ram_1r1w #(
    .WIDTH        (WIDTH),
    .DEPTH        (DEPTH),
    .WRITE_ON_FALL(WRITE_ON_FALL)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (1'b1),
    .re_i   (re),
    .raddr_i(raddr),
    .rdata_o(rdata),
    .we_i   (we),
    .waddr_i(waddr),
    .wdata_i(wdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Half the traffic stays in a small window so reads find written rows
  function automatic logic [AddrWidth-1:0] random_address(int unsigned window_base);
    if ($urandom_range(0, 1) == 0) begin
      return AddrWidth'((window_base + $urandom_range(0, 7)) % DEPTH);
    end
    return AddrWidth'($urandom_range(0, DEPTH - 1));
  endfunction

  initial begin
    int unsigned window_base;

    errors_o      = 0;
    checks_o      = 0;
    done_o        = 1'b0;
    have_expected = 1'b0;
    re            = 1'b0;
    we            = 1'b0;
    raddr         = '0;
    waddr         = '0;
    wdata         = '0;
    window_base   = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // A falling-edge write samples its inputs at the falling edge, so they
      // change just after the rising edge instead
      if (WRITE_ON_FALL) begin
        @(posedge clk_i);
        #1;
      end else begin
        @(negedge clk_i);
      end

      // Read data is defined only in the cycle after the read
      if (have_expected) begin
        checks_o++;
        if (rdata !== expected_rdata) begin
          errors_o++;
          $error("%0dx%0d: read data %h, model %h", DEPTH, WIDTH, rdata, expected_rdata);
        end
      end

      if (cycle % 256 == 0) begin
        window_base = $urandom_range(0, DEPTH - 1);
      end
      re            = ($urandom_range(1, 100) <= 60);
      we            = ($urandom_range(1, 100) <= 60);
      raddr         = random_address(window_base);
      waddr         = random_address(window_base);
      wdata         = random_word();

      // A read of the row written in the same cycle is undefined
      have_expected = re && model.exists(32'(raddr)) && !(we && waddr == raddr);
      if (have_expected) begin
        expected_rdata = model[32'(raddr)];
      end
      if (we) begin
        model[32'(waddr)] = wdata;
      end
    end

    re     = 1'b0;
    we     = 1'b0;
    done_o = 1'b1;
  end

endmodule
