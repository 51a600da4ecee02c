// ============================================================================
// tb_ram_sp_lane.sv
// Random traffic and checking for one kd_ram_sp shape
// ============================================================================

module tb_ram_sp_lane #(
  parameter int unsigned WIDTH  = 32,
  parameter int unsigned DEPTH  = 256,
  parameter int unsigned CYCLES = 20000
) (
  input  logic        clk_i,
  output int unsigned errors_o,
  output int unsigned checks_o,
  output logic        done_o
);

  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  logic [    WIDTH-1:0] model          [int unsigned];
  logic [    WIDTH-1:0] expected_rdata;
  bit                   have_expected;

  kd_ram_sp #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i  (clk_i),
    .rst_ni (1'b1),
    .req_i  (req),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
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
    req           = 1'b0;
    we            = 1'b0;
    addr          = '0;
    wdata         = '0;
    window_base   = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      // The last read value must hold through writes and idle cycles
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
      req   = ($urandom_range(1, 100) <= 70);
      we    = ($urandom_range(1, 100) <= 50);
      addr  = random_address(window_base);
      wdata = random_word();

      if (req && !we) begin
        have_expected  = model.exists(32'(addr));
        expected_rdata = have_expected ? model[32'(addr)] : '0;
      end
      if (req && we) begin
        model[32'(addr)] = wdata;
      end
    end

    req    = 1'b0;
    done_o = 1'b1;
  end

endmodule
