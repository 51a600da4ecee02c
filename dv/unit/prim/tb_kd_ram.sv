// ============================================================================
// tb_kd_ram.sv
// RAM wrappers at several shapes against a row model
// ============================================================================

module tb_kd_ram;

  // --------------------------------------------------------------------------
  // Shapes
  // --------------------------------------------------------------------------

  // Single port: L1 data, dirty mask, a ragged shape, a flop array, the journal
  localparam int unsigned SpLanes = 5;
  localparam int unsigned SpWidth[SpLanes] = '{512, 64, 70, 100, 13};
  localparam int unsigned SpDepth[SpLanes] = '{256, 2048, 300, 40, 1024};

  // 1R1W: MSHR payload, AXI beat buffer, write-back data, a flop array, a
  // falling-edge write like the response queue
  localparam int unsigned RfLanes = 5;
  localparam int unsigned RfWidth[RfLanes] = '{640, 256, 512, 100, 560};
  localparam int unsigned RfDepth[RfLanes] = '{384, 64, 32, 16, 16};
  localparam bit RfWriteOnFall[RfLanes] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1};

  localparam int unsigned Cycles = 20000;

  logic        clk_i;
  int unsigned sp_errors[SpLanes];
  int unsigned sp_checks[SpLanes];
  logic        sp_done  [SpLanes];
  int unsigned rf_errors[RfLanes];
  int unsigned rf_checks[RfLanes];
  logic        rf_done  [RfLanes];

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  for (genvar lane = 0; lane < SpLanes; lane++) begin : g_sp
    tb_ram_sp_lane #(
      .WIDTH (SpWidth[lane]),
      .DEPTH (SpDepth[lane]),
      .CYCLES(Cycles)
    ) u_lane (
      .clk_i   (clk_i),
      .errors_o(sp_errors[lane]),
      .checks_o(sp_checks[lane]),
      .done_o  (sp_done[lane])
    );
  end

  for (genvar lane = 0; lane < RfLanes; lane++) begin : g_rf
    tb_ram_1r1w_lane #(
      .WIDTH        (RfWidth[lane]),
      .DEPTH        (RfDepth[lane]),
      .CYCLES       (Cycles),
      .WRITE_ON_FALL(RfWriteOnFall[lane])
    ) u_lane (
      .clk_i   (clk_i),
      .errors_o(rf_errors[lane]),
      .checks_o(rf_checks[lane]),
      .done_o  (rf_done[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  initial begin
    int unsigned errors;

    errors = 0;
    repeat (Cycles + 2) @(posedge clk_i);

    for (int unsigned lane = 0; lane < SpLanes; lane++) begin
      $display("sp   %5dx%-4d %6d checks %4d errors", SpDepth[lane], SpWidth[lane],
               sp_checks[lane], sp_errors[lane]);
      errors += sp_errors[lane];
      if (!sp_done[lane] || sp_checks[lane] < Cycles / 10) begin
        errors++;
        $error("single-port lane %0d checked too few reads", lane);
      end
    end
    for (int unsigned lane = 0; lane < RfLanes; lane++) begin
      $display("1r1w %5dx%-4d %6d checks %4d errors", RfDepth[lane], RfWidth[lane],
               rf_checks[lane], rf_errors[lane]);
      errors += rf_errors[lane];
      if (!rf_done[lane] || rf_checks[lane] < Cycles / 10) begin
        errors++;
        $error("1R1W lane %0d checked too few reads", lane);
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
