// ============================================================================
// kd_xbar_tb.sv
// Self-checking crossbar testbench
// ============================================================================

module kd_xbar_tb;
  import kd_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int unsigned WarmupCycles = 500;
  localparam int unsigned MeasureCycles = 10_000;
  localparam real MinThroughput = 0.92;
  localparam real MinFairShare = 0.75;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned ErrorLimit = 20;
  localparam int unsigned AuditCycles = 400;
  localparam int unsigned DrainCycles = 3_000;
  localparam int unsigned InitDelayMax = 40;
  localparam int unsigned SeqWidth = 20;
  localparam int unsigned GenWidth = SRC_TAG_W - SeqWidth;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic     clk;
  logic     rst_n;

  logic     req_valid     [ CORES];
  logic     req_ready     [ CORES];
  kd_xreq_t req           [ CORES];
  logic     slv_req_valid [SLICES];
  kd_xreq_t slv_req       [SLICES];
  logic     slv_req_credit[SLICES];
  logic     slv_rsp_valid [SLICES];
  logic     slv_rsp_ready [SLICES];
  kd_xrsp_t slv_rsp       [SLICES];
  logic     rsp_valid     [ CORES];
  kd_xrsp_t rsp           [ CORES];
  logic     rsp_credit    [ CORES];

  kd_xbar u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .req_valid_i     (req_valid),
    .req_ready_o     (req_ready),
    .req_i           (req),
    .slv_req_valid_o (slv_req_valid),
    .slv_req_o       (slv_req),
    .slv_req_credit_i(slv_req_credit),
    .slv_rsp_valid_i (slv_rsp_valid),
    .slv_rsp_ready_o (slv_rsp_ready),
    .slv_rsp_i       (slv_rsp),
    .rsp_valid_o     (rsp_valid),
    .rsp_o           (rsp),
    .rsp_credit_i    (rsp_credit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------

  // Traffic shape, set by the test sequence
  bit                             traffic_on;
  int unsigned                    req_offer_pct;
  int unsigned                    rsp_offer_pct;
  int unsigned                    credit_pct;
  int                             hot_slice;
  int                             hot_core;
  bit                             random_starve;
  bit                             measuring;

  // Reference model: one queue per source and destination
  kd_xreq_t                       req_expect      [ CORES] [SLICES][$];
  kd_xrsp_t                       rsp_expect      [SLICES] [ CORES][$];

  // Source state
  logic            [GenWidth-1:0] generation;
  logic            [SeqWidth-1:0] req_seq         [ CORES];
  logic            [SeqWidth-1:0] rsp_seq         [SLICES];

  // Sink state
  int unsigned                    slice_owed      [SLICES];
  int unsigned                    slice_pulses    [SLICES];
  int unsigned                    slice_received  [SLICES];
  int unsigned                    slice_init_wait [SLICES];
  int unsigned                    slice_starve    [SLICES];
  bit                             slice_hold      [SLICES];
  int unsigned                    core_owed       [ CORES];
  int unsigned                    core_pulses     [ CORES];
  int unsigned                    core_received   [ CORES];
  int unsigned                    core_init_wait  [ CORES];
  int unsigned                    core_starve     [ CORES];
  bit                             core_hold       [ CORES];

  // Measurement window counts
  int unsigned                    req_accepted_win[ CORES];
  int unsigned                    rsp_accepted_win[SLICES];
  int unsigned                    slice_recv_win  [SLICES];
  int unsigned                    core_recv_win   [ CORES];

  int unsigned                    cycle;
  int unsigned                    errors;
  int unsigned                    checks;
  longint unsigned                total_received;

  // --------------------------------------------------------------------------
  // Checking helpers
  // --------------------------------------------------------------------------

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= ErrorLimit) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Destination slice as the address map defines it: the line address XOR
  // folded log2(SLICES) bits at a time, or the low bits for system fences.
  function automatic int model_slice(kd_xreq_t request);
    int                     slice_bits;
    logic [LINE_ADDR_W-1:0] rest;
    int                     folded;
    if (SLICES == 1) begin
      return 0;
    end
    slice_bits = $clog2(SLICES);
    if (request.op == XOP_SYS_REL || request.op == XOP_SYS_ACQ) begin
      return int'(request.addr % LINE_ADDR_W'(SLICES));
    end
    folded = 0;
    rest   = request.addr;
    while (rest != '0) begin
      folded ^= int'(rest % LINE_ADDR_W'(SLICES));
      rest = rest >> slice_bits;
    end
    return folded;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int word = 0; word < LINE_W / 32; word++) begin
      line[word*32+:32] = $urandom();
    end
    return line;
  endfunction

  // Flip the low address bits so that the line lands on the given slice
  function automatic logic [LINE_ADDR_W-1:0] steer(kd_xreq_t request, int slice);
    int                     now;
    logic [LINE_ADDR_W-1:0] address;
    address = request.addr;
    now     = model_slice(request);
    address = address ^ LINE_ADDR_W'(now ^ slice);
    return address;
  endfunction

  // Mostly reads and writes, with atomics and system fences mixed in
  function automatic kd_xop_e random_op();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 40) begin
      return XOP_READ;
    end
    if (pick < 80) begin
      return XOP_WRITE;
    end
    if (pick < 90) begin
      return XOP_ATOMIC;
    end
    if (pick < 95) begin
      return XOP_SYS_REL;
    end
    return XOP_SYS_ACQ;
  endfunction

  function automatic kd_xreq_t new_request(int core);
    kd_xreq_t request;
    request.op      = random_op();
    request.scope   = kd_scope_e'($urandom_range(2));
    request.amo     = kd_amo_e'($urandom_range(9));
    request.size    = kd_amo_size_e'($urandom_range(1));
    request.src     = core_id_t'(core);
    request.tag     = {generation, req_seq[core]};
    request.addr    = line_addr_t'({$urandom(), $urandom()});
    request.be      = {$urandom(), $urandom()};
    request.data    = random_line();
    request.compare = {$urandom(), $urandom()};
    if (hot_slice >= 0) begin
      request.addr = steer(request, hot_slice);
    end
    req_seq[core]++;
    return request;
  endfunction

  function automatic kd_xrsp_t new_response(int slice);
    kd_xrsp_t response;
    response.kind = kd_xrsp_kind_e'($urandom_range(2));
    response.dst  = core_id_t'((hot_core >= 0) ? hot_core : $urandom_range(CORES - 1));
    response.src  = slice_id_t'(slice);
    response.tag  = {generation, rsp_seq[slice]};
    response.err  = 1'($urandom_range(1));
    response.data = random_line();
    rsp_seq[slice]++;
    return response;
  endfunction

  function automatic bit draw(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Core sources
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        if (req_valid[core] && req_ready[core]) begin
          req_expect[core][model_slice(req[core])].push_back(req[core]);
          if (measuring) begin
            req_accepted_win[core]++;
          end
        end
        if (!req_valid[core] || req_ready[core]) begin
          if (traffic_on && draw(req_offer_pct)) begin
            req_valid[core] <= 1'b1;
            req[core]       <= new_request(core);
          end else begin
            req_valid[core] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slice sources
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if (slv_rsp_valid[slice] && slv_rsp_ready[slice]) begin
          rsp_expect[slice][slv_rsp[slice].dst].push_back(slv_rsp[slice]);
          if (measuring) begin
            rsp_accepted_win[slice]++;
          end
        end
        if (!slv_rsp_valid[slice] || slv_rsp_ready[slice]) begin
          if (traffic_on && draw(rsp_offer_pct)) begin
            slv_rsp_valid[slice] <= 1'b1;
            slv_rsp[slice]       <= new_response(slice);
          end else begin
            slv_rsp_valid[slice] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slice sinks
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        kd_xreq_t seen;
        int       source;

        // Check against the model
        if (slv_req_valid[slice]) begin
          seen   = slv_req[slice];
          source = int'(seen.src);
          checks++;
          total_received++;
          slice_received[slice]++;
          slice_owed[slice]++;
          if (measuring) begin
            slice_recv_win[slice]++;
          end
          if (slice_received[slice] > slice_pulses[slice]) begin
            fail($sformatf("slice %0d received more requests than credits given", slice));
          end
          if (source >= CORES) begin
            fail($sformatf("slice %0d request from unknown source %0d", slice, source));
          end else if (req_expect[source][slice].size() == 0) begin
            fail($sformatf(
                 "slice %0d unexpected request tag %h from core %0d", slice, seen.tag, source));
          end else if (req_expect[source][slice][0] !== seen) begin
            fail($sformatf(
                 "slice %0d request tag %h from core %0d, expected tag %h",
                 slice,
                 seen.tag,
                 source,
                 req_expect[source][slice][0].tag
                 ));
            void'(req_expect[source][slice].pop_front());
          end else begin
            void'(req_expect[source][slice].pop_front());
          end
        end

        // Credit return
        if (random_starve && slice_starve[slice] == 0 && draw(1)) begin
          slice_starve[slice] = $urandom_range(400, 50);
        end
        slv_req_credit[slice] <= 1'b0;
        if (slice_init_wait[slice] != 0) begin
          slice_init_wait[slice]--;
        end else if (slice_starve[slice] != 0) begin
          slice_starve[slice]--;
        end else if (!slice_hold[slice] && slice_owed[slice] != 0 && draw(credit_pct)) begin
          slv_req_credit[slice] <= 1'b1;
          slice_owed[slice]--;
          slice_pulses[slice]++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Core sinks
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        kd_xrsp_t seen;
        int       source;

        // Check against the model
        if (rsp_valid[core]) begin
          seen   = rsp[core];
          source = int'(seen.src);
          checks++;
          total_received++;
          core_received[core]++;
          core_owed[core]++;
          if (measuring) begin
            core_recv_win[core]++;
          end
          if (core_received[core] > core_pulses[core]) begin
            fail($sformatf("core %0d received more responses than credits given", core));
          end
          if (int'(seen.dst) != core) begin
            fail($sformatf("core %0d got a response for core %0d", core, seen.dst));
          end
          if (source >= SLICES) begin
            fail($sformatf("core %0d response from unknown slice %0d", core, source));
          end else if (rsp_expect[source][core].size() == 0) begin
            fail($sformatf(
                 "core %0d unexpected response tag %h from slice %0d", core, seen.tag, source));
          end else if (rsp_expect[source][core][0] !== seen) begin
            fail($sformatf(
                 "core %0d response tag %h from slice %0d, expected tag %h",
                 core,
                 seen.tag,
                 source,
                 rsp_expect[source][core][0].tag
                 ));
            void'(rsp_expect[source][core].pop_front());
          end else begin
            void'(rsp_expect[source][core].pop_front());
          end
        end

        // Credit return
        if (random_starve && core_starve[core] == 0 && draw(1)) begin
          core_starve[core] = $urandom_range(400, 50);
        end
        rsp_credit[core] <= 1'b0;
        if (core_init_wait[core] != 0) begin
          core_init_wait[core]--;
        end else if (core_starve[core] != 0) begin
          core_starve[core]--;
        end else if (!core_hold[core] && core_owed[core] != 0 && draw(credit_pct)) begin
          rsp_credit[core] <= 1'b1;
          core_owed[core]--;
          core_pulses[core]++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset checks and watchdog
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
    end
    if (!rst_n) begin
      for (int core = 0; core < CORES; core++) begin
        if (req_ready[core] || rsp_valid[core]) begin
          fail($sformatf("core %0d port active in reset", core));
        end
      end
      for (int slice = 0; slice < SLICES; slice++) begin
        if (slv_rsp_ready[slice] || slv_req_valid[slice]) begin
          fail($sformatf("slice %0d port active in reset", slice));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence steps
  // --------------------------------------------------------------------------

  // Reset asserts between edges, as an asynchronous reset may. Everything in
  // flight is dropped, and the generation field of the tag changes so that a
  // stale entry showing up afterwards fails the check.
  task automatic apply_reset(int unsigned length);
    #1;
    rst_n = 1'b0;
    generation++;
    for (int core = 0; core < CORES; core++) begin
      req_valid[core]  <= 1'b0;
      rsp_credit[core] <= 1'b0;
      for (int slice = 0; slice < SLICES; slice++) begin
        req_expect[core][slice].delete();
        rsp_expect[slice][core].delete();
      end
      core_owed[core]      = L1_RSP_DEPTH;
      core_pulses[core]    = 0;
      core_received[core]  = 0;
      core_init_wait[core] = $urandom_range(InitDelayMax);
      core_starve[core]    = 0;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      slv_rsp_valid[slice]  <= 1'b0;
      slv_req_credit[slice] <= 1'b0;
      slice_owed[slice]      = INGRESS_DEPTH;
      slice_pulses[slice]    = 0;
      slice_received[slice]  = 0;
      slice_init_wait[slice] = $urandom_range(InitDelayMax);
      slice_starve[slice]    = 0;
    end
    repeat (length) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_holds(int index, bit value);
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_hold[slice] = (slice == index) ? value : 1'b0;
    end
    for (int core = 0; core < CORES; core++) begin
      core_hold[core] = (core == index) ? value : 1'b0;
    end
  endtask

  // Withhold credits at one output of each network until every credit the
  // sink has returned is used up. A lost credit leaves the count short.
  task automatic audit_credits();
    int outputs;
    outputs       = (SLICES > CORES) ? SLICES : CORES;
    random_starve = 1'b0;
    credit_pct    = 100;
    repeat (InitDelayMax + 100) @(posedge clk);
    for (int index = 0; index < outputs; index++) begin
      set_holds(index, 1'b1);
      repeat (AuditCycles) @(posedge clk);
      if (index < SLICES && slice_received[index] != slice_pulses[index]) begin
        fail($sformatf(
             "slice %0d used %0d of %0d credits", index, slice_received[index], slice_pulses[index]
             ));
      end
      if (index < CORES && core_received[index] != core_pulses[index]) begin
        fail($sformatf(
             "core %0d used %0d of %0d credits", index, core_received[index], core_pulses[index]));
      end
      checks++;
      set_holds(index, 1'b0);
    end
  endtask

  // Stop traffic, return every credit, and require every queue to empty
  task automatic drain();
    int unsigned left;
    traffic_on    = 1'b0;
    random_starve = 1'b0;
    credit_pct    = 100;
    set_holds(-1, 1'b0);
    repeat (DrainCycles) @(posedge clk);
    left = 0;
    for (int core = 0; core < CORES; core++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        left += req_expect[core][slice].size();
        left += rsp_expect[slice][core].size();
      end
    end
    if (left != 0) begin
      fail($sformatf("%0d accepted messages never delivered", left));
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      if (slice_owed[slice] != 0 || slv_req_valid[slice]) begin
        fail($sformatf("slice %0d still busy after drain", slice));
      end
    end
  endtask

  task automatic run_random(int unsigned cycles);
    traffic_on = 1'b1;
    repeat (cycles / 100) begin
      req_offer_pct = $urandom_range(100, 10);
      rsp_offer_pct = $urandom_range(100, 10);
      credit_pct    = $urandom_range(100, 20);
      repeat (100) @(posedge clk);
    end
  endtask

  task automatic run_hotspot(int unsigned cycles);
    hot_slice     = $urandom_range(SLICES - 1);
    hot_core      = $urandom_range(CORES - 1);
    req_offer_pct = 100;
    rsp_offer_pct = 100;
    traffic_on    = 1'b1;
    repeat (cycles) @(posedge clk);
    hot_slice = -1;
    hot_core  = -1;
  endtask

  task automatic measure_throughput();
    real         rate;
    real         lowest_req;
    real         lowest_rsp;
    real         share;
    int unsigned total;

    traffic_on    = 1'b1;
    random_starve = 1'b0;
    req_offer_pct = 100;
    rsp_offer_pct = 100;
    credit_pct    = 100;
    repeat (WarmupCycles) @(posedge clk);
    measuring = 1'b1;
    repeat (MeasureCycles) @(posedge clk);
    measuring  = 1'b0;

    // Request network, per slice output
    lowest_req = 1.0;
    for (int slice = 0; slice < SLICES; slice++) begin
      rate = real'(slice_recv_win[slice]) / MeasureCycles;
      $display("request  slice %0d: %0.4f per cycle", slice, rate);
      lowest_req = (rate < lowest_req) ? rate : lowest_req;
    end

    // Response network. Four slices cannot fill eight core outputs, so the
    // figure is taken per slice, the narrow side.
    lowest_rsp = 1.0;
    for (int slice = 0; slice < SLICES; slice++) begin
      rate = real'(rsp_accepted_win[slice]) / MeasureCycles;
      $display("response slice %0d: %0.4f per cycle", slice, rate);
      lowest_rsp = (rate < lowest_rsp) ? rate : lowest_rsp;
    end
    for (int core = 0; core < CORES; core++) begin
      $display("response core  %0d: %0.4f per cycle", core,
               real'(core_recv_win[core]) / MeasureCycles);
    end
    $display("THROUGHPUT request %0.4f response %0.4f (minimum per port, target %0.2f)",
             lowest_req, lowest_rsp, MinThroughput);
    if (lowest_req < MinThroughput) begin
      fail($sformatf("request throughput %0.4f below %0.2f", lowest_req, MinThroughput));
    end
    if (lowest_rsp < MinThroughput) begin
      fail($sformatf("response throughput %0.4f below %0.2f", lowest_rsp, MinThroughput));
    end

    // Round-robin fairness between saturated inputs
    total = 0;
    for (int core = 0; core < CORES; core++) begin
      total += req_accepted_win[core];
    end
    for (int core = 0; core < CORES; core++) begin
      share = real'(req_accepted_win[core]) * CORES / total;
      if (share < MinFairShare) begin
        fail($sformatf("core %0d got %0.2f of a fair share", core, share));
      end
    end
    checks++;
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------

  initial begin
    string       test_name;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("test %s, seed %0d, configuration %s", test_name, seed, CFG_NAME);

    cycle          = 0;
    errors         = 0;
    checks         = 0;
    total_received = 0;
    generation     = '0;
    traffic_on     = 1'b0;
    random_starve  = 1'b0;
    measuring      = 1'b0;
    hot_slice      = -1;
    hot_core       = -1;
    credit_pct     = 100;
    req_offer_pct  = 50;
    rsp_offer_pct  = 50;
    for (int core = 0; core < CORES; core++) begin
      req_seq[core]          = '0;
      core_hold[core]        = 1'b0;
      req_accepted_win[core] = 0;
      core_recv_win[core]    = 0;
    end
    for (int slice = 0; slice < SLICES; slice++) begin
      rsp_seq[slice]          = '0;
      slice_hold[slice]       = 1'b0;
      rsp_accepted_win[slice] = 0;
      slice_recv_win[slice]   = 0;
    end

    // Start high so that the first assertion is an edge for the flops
    rst_n = 1'b1;
    apply_reset(4);

    case (test_name)
      "random": begin
        traffic_on    = 1'b1;
        random_starve = 1'b1;
        run_random(12_000);
        run_hotspot(2_000);
        random_starve = 1'b0;
        run_random(4_000);
        audit_credits();
        drain();
      end
      "reset": begin
        random_starve = 1'b1;
        for (int round = 0; round < 8; round++) begin
          traffic_on = 1'b1;
          run_random(100 * $urandom_range(12, 3));
          repeat ($urandom_range(99)) @(posedge clk);
          apply_reset($urandom_range(6, 1));
        end
        random_starve = 1'b0;
        run_random(1500);
        audit_credits();
        drain();
      end
      "throughput": begin
        measure_throughput();
        drain();
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    $display("%0d messages delivered, %0d checks, %0d errors", total_received, checks, errors);
    if (total_received < 1000) begin
      fail("too little traffic for a meaningful result");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
