// ============================================================================
// tb_kd_top.sv
// Top-level testbench of the cache hierarchy
// ============================================================================

`include "kd_assert.svh"

module tb_kd_top
  import kd_pkg::*;
  import kd_ref_pkg::*;
  import kd_tb_pkg::*;
;

  localparam time HalfPeriod = 938ps;
  localparam int unsigned ResetCycles = 8;
  localparam int InternalReset = 3;
  localparam int unsigned Pairs = (CORES > 1) ? CORES / 2 : 1;
  localparam line_addr_t SharedBase = line_addr_t'(34'h0_0100_0000);
  localparam line_addr_t PrivateBase = line_addr_t'(34'h0_0200_0000);
  localparam line_addr_t HostBase = line_addr_t'(34'h0_0300_0000);
  localparam line_addr_t PoolBase = line_addr_t'(34'h0_0400_0000);
  localparam line_addr_t SweepBase = line_addr_t'(34'h1_0000_0000);
  localparam line_addr_t SweepStride = line_addr_t'(34'h0_1000_0000);
  localparam line_addr_t AlignedBase = line_addr_t'(34'h0_0010_0000);
  localparam int unsigned AlignedBit = 20;
  localparam int unsigned PoolLines = (CORES == 8) ? 8192 : L2_SETS * L2_WAYS * SLICES / 2;
  localparam real HitTarget = 3.6;
  localparam real BusyTarget = 0.90;
  localparam logic [31:0] StatusInitBusy = 32'h0000_0004;
  localparam logic [APB_ADDR_W-1:0] UnmappedAddresses[3] = '{12'h002, 12'h018, 12'hffc};

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  logic         clk_i;
  logic         rst_ni;
  logic         core_req_valid[ CORES];
  logic         core_req_ready[ CORES];
  kd_core_req_t core_req      [ CORES];
  logic         core_rsp_valid[ CORES];
  kd_core_rsp_t core_rsp      [ CORES];
  logic         aw_valid      [SLICES];
  logic         aw_ready      [SLICES];
  kd_axi_aw_t   aw            [SLICES];
  logic         w_valid       [SLICES];
  logic         w_ready       [SLICES];
  kd_axi_w_t    w             [SLICES];
  logic         b_valid       [SLICES];
  logic         b_ready       [SLICES];
  kd_axi_b_t    b             [SLICES];
  logic         ar_valid      [SLICES];
  logic         ar_ready      [SLICES];
  kd_axi_ar_t   ar            [SLICES];
  logic         r_valid       [SLICES];
  logic         r_ready       [SLICES];
  kd_axi_r_t    r             [SLICES];
  logic         far_req_valid [SLICES];
  logic         far_req_ready [SLICES];
  kd_far_req_t  far_req       [SLICES];
  logic         far_rsp_valid [SLICES];
  logic         far_rsp_ready [SLICES];
  kd_far_rsp_t  far_rsp       [SLICES];
  kd_apb_req_t  apb_req;
  kd_apb_rsp_t  apb_rsp;
  logic         irq;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  kd_top u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .core_req_valid_i(core_req_valid),
    .core_req_ready_o(core_req_ready),
    .core_req_i      (core_req),
    .core_rsp_valid_o(core_rsp_valid),
    .core_rsp_o      (core_rsp),
    .axi_aw_valid_o  (aw_valid),
    .axi_aw_ready_i  (aw_ready),
    .axi_aw_o        (aw),
    .axi_w_valid_o   (w_valid),
    .axi_w_ready_i   (w_ready),
    .axi_w_o         (w),
    .axi_b_valid_i   (b_valid),
    .axi_b_ready_o   (b_ready),
    .axi_b_i         (b),
    .axi_ar_valid_o  (ar_valid),
    .axi_ar_ready_i  (ar_ready),
    .axi_ar_o        (ar),
    .axi_r_valid_i   (r_valid),
    .axi_r_ready_o   (r_ready),
    .axi_r_i         (r),
    .far_req_valid_o (far_req_valid),
    .far_req_ready_i (far_req_ready),
    .far_req_o       (far_req),
    .far_rsp_valid_i (far_rsp_valid),
    .far_rsp_ready_o (far_rsp_ready),
    .far_rsp_i       (far_rsp),
    .apb_i           (apb_req),
    .apb_o           (apb_rsp),
    .irq_o           (irq)
  );

  // --------------------------------------------------------------------------
  // Agents
  // --------------------------------------------------------------------------

  for (genvar core = 0; core < CORES; core++) begin : gen_core
    kd_tb_core_agent #(
      .CORE(core)
    ) u_agent (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_o(core_req_valid[core]),
      .req_ready_i(core_req_ready[core]),
      .req_o      (core_req[core]),
      .rsp_valid_i(core_rsp_valid[core]),
      .rsp_i      (core_rsp[core])
    );
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : gen_slice
    kd_tb_axi_memory #(
      .PORT(slice)
    ) u_memory (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .aw_valid_i(aw_valid[slice]),
      .aw_ready_o(aw_ready[slice]),
      .aw_i      (aw[slice]),
      .w_valid_i (w_valid[slice]),
      .w_ready_o (w_ready[slice]),
      .w_i       (w[slice]),
      .b_valid_o (b_valid[slice]),
      .b_ready_i (b_ready[slice]),
      .b_o       (b[slice]),
      .ar_valid_i(ar_valid[slice]),
      .ar_ready_o(ar_ready[slice]),
      .ar_i      (ar[slice]),
      .r_valid_o (r_valid[slice]),
      .r_ready_i (r_ready[slice]),
      .r_o       (r[slice])
    );

    kd_tb_far_atomic #(
      .PORT(slice)
    ) u_far (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(far_req_valid[slice]),
      .req_ready_o(far_req_ready[slice]),
      .req_i      (far_req[slice]),
      .rsp_valid_o(far_rsp_valid[slice]),
      .rsp_ready_i(far_rsp_ready[slice]),
      .rsp_o      (far_rsp[slice]),
      .aw_valid_i (aw_valid[slice]),
      .aw_ready_i (aw_ready[slice]),
      .aw_i       (aw[slice]),
      .b_valid_i  (b_valid[slice]),
      .b_ready_i  (b_ready[slice]),
      .b_i        (b[slice])
    );
  end

  // --------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // --------------------------------------------------------------------------

  initial begin
    clk_i = 1'b0;
    forever #(HalfPeriod) clk_i = ~clk_i;
  end

  always @(negedge clk_i) begin
    env.cycle++;
    env.reset_age = rst_ni ? 0 : env.reset_age + 1;
    if (env.measuring) begin
      foreach (env.outstanding[core]) begin
        env.window_loads_open += env.outstanding[core];
        if (env.outstanding[core] > env.window_outstanding_peak) begin
          env.window_outstanding_peak = env.outstanding[core];
        end
      end
    end
    env.run_age = rst_ni ? env.run_age + 1 : 0;
    if (env.measuring) begin
      env.window_cycles++;
    end
    if (env.cycle > int'(env.max_cycles)) begin
      env.fail($sformatf("watchdog: %0d cycles", env.max_cycles));
    end
    if (!env.quiet() && env.cycle - env.last_progress > int'(HANG_CYCLES)) begin
      string counts;
      counts = "";
      foreach (env.outstanding[core]) begin
        counts = {counts, $sformatf(" %0d", env.outstanding[core])};
      end
      env.fail($sformatf("no response for %0d cycles, outstanding per core:%s", HANG_CYCLES, counts
               ));
    end
  end

  // --------------------------------------------------------------------------
  // Outputs in reset and idle channels
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    for (int slice = 0; slice < SLICES; slice++) begin
      if (env.reset_age > 1 && (aw_valid[slice] || w_valid[slice] || ar_valid[slice]
                      || far_req_valid[slice])) begin
        env.fail($sformatf("slice %0d drives a valid in reset", slice));
      end
      if (rst_ni && env.run_age > InternalReset && !b_ready[slice]) begin
        env.fail($sformatf("slice %0d B ready low after reset", slice));
      end
      // The far-response ready rises with the end of reset and may fall
      // later while the slice's response queue is full
      if (rst_ni && env.run_age == InternalReset + 1 && !far_rsp_ready[slice]) begin
        env.fail($sformatf("slice %0d far-atomic response ready low after reset", slice));
      end
    end
  end

  // Interrupt enables reset to zero and no test sets them
  always @(posedge clk_i) begin
    if (env.reset_age > 1 && irq) begin
      env.fail("irq_o high in reset");
    end
    if (rst_ni && irq) begin
      env.fail("irq_o high with every interrupt disabled");
    end
  end

  // --------------------------------------------------------------------------
  // Reset and phases
  // --------------------------------------------------------------------------

  // Reset is asserted between edges, as an asynchronous source would
  task automatic apply_reset(bit probe_status = 1'b0);
    int                           released;
    bit                           ready_seen  [CORES];
    logic        [APB_DATA_W-1:0] status;
    logic                         slverr;
    int unsigned                  first_taken;

    @(negedge clk_i);
    #(HalfPeriod / 2) rst_ni = 1'b0;
    env.model.restart();
    repeat (ResetCycles) @(negedge clk_i);
    rst_ni   = 1'b1;
    released = env.cycle;
    env.progress();

    foreach (ready_seen[core]) begin
      ready_seen[core] = 1'b0;
    end
    first_taken = 0;
    fork
      begin
        for (int unsigned wait_cycles = 0; wait_cycles <= READY_LIMIT; wait_cycles++) begin
          @(posedge clk_i);
          foreach (ready_seen[core]) begin
            if (!ready_seen[core] && core_req_ready[core] && core_req_valid[core]) begin
              first_taken++;
            end
            ready_seen[core] |= core_req_ready[core];
          end
          if (ready_seen.and() == 1'b1) begin
            break;
          end
        end
      end
      begin
        // Tag initialization is still running a few cycles after reset
        if (probe_status) begin
          repeat (3) @(negedge clk_i);
          apb_read(CSR_STATUS, status, slverr);
          $display("STATUS during initialization 0x%08h", status);
          if (slverr || status != StatusInitBusy) begin
            env.fail($sformatf(
                     "STATUS reads 0x%08h slverr %0d during initialization, expected 0x%08h",
                     status,
                     slverr,
                     StatusInitBusy
                     ));
          end
        end
      end
    join
    foreach (ready_seen[core]) begin
      if (!ready_seen[core]) begin
        env.fail($sformatf("core %0d ready still low %0d cycles after reset", core, READY_LIMIT));
      end
    end
    $display("[%0d] ready %0d cycles after reset", env.cycle, env.cycle - released);

    // A request held through reset is taken in the first cycle of ready
    if (env.hold_in_reset && first_taken != CORES) begin
      env.fail($sformatf("%0d of %0d waiting requests taken when ready rose", first_taken, CORES));
    end
  endtask

  task automatic wait_idle(string phase);
    int started;
    started = env.cycle;
    do begin
      @(negedge clk_i);
    end while (!env.idle());
    $display("[%0d] %s done in %0d cycles", env.cycle, phase, env.cycle - started);
  endtask

  function automatic kd_tb_random random_for(int unsigned stream);
    kd_tb_random random;
    random = new(env.seed, stream);
    return random;
  endfunction

  function automatic void set_queue(int unsigned core, kd_tb_op_t ops[$]);
    kd_tb_stream stream;
    stream            = new();
    stream.queue      = ops;
    env.streams[core] = stream;
  endfunction

  task automatic fence_all(kd_fence_e fence);
    kd_tb_op_t ops[$];
    ops = '{fence_op(fence, SCOPE_DEV)};
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, ops);
    end
    wait_idle($sformatf("device %s on every core", fence.name()));
  endtask

  // Every core releases, then acquires and reads every line at device and
  // workgroup scope
  task automatic audit(line_addr_t lines[$]);
    kd_tb_op_t ops[$];
    fence_all(FENCE_REL);
    for (int unsigned core = 0; core < CORES; core++) begin
      ops = '{fence_op(FENCE_ACQ, SCOPE_DEV)};
      foreach (lines[position]) begin
        ops.push_back(load_op(lines[position], SCOPE_DEV));
      end
      foreach (lines[position]) begin
        ops.push_back(load_op(lines[position], SCOPE_WG));
      end
      set_queue(core, ops);
    end
    wait_idle("audit");
  endtask

  function automatic void require(string what, longint seen, longint minimum);
    $display("%-24s %0d (minimum %0d)", what, seen, minimum);
    if (seen < minimum) begin
      env.fail($sformatf("%s: %0d, fewer than %0d", what, seen, minimum));
    end
  endfunction

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------

  // The slave has no wait states, so PREADY must be high in the access phase
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          output logic slverr);
    @(negedge clk_i);
    apb_req       = '0;
    apb_req.psel  = 1'b1;
    apb_req.paddr = addr;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    @(posedge clk_i);
    if (!apb_rsp.pready) begin
      env.fail($sformatf("APB read of 0x%03h: PREADY low in the access phase", addr));
    end
    data   = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(negedge clk_i);
    apb_req = '0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           output logic slverr);
    @(negedge clk_i);
    apb_req        = '0;
    apb_req.psel   = 1'b1;
    apb_req.pwrite = 1'b1;
    apb_req.paddr  = addr;
    apb_req.pwdata = data;
    apb_req.pstrb  = '1;
    @(negedge clk_i);
    apb_req.penable = 1'b1;
    @(posedge clk_i);
    if (!apb_rsp.pready) begin
      env.fail($sformatf("APB write of 0x%03h: PREADY low in the access phase", addr));
    end
    slverr = apb_rsp.pslverr;
    @(negedge clk_i);
    apb_req = '0;
  endtask

  // --------------------------------------------------------------------------
  // Line sets
  // --------------------------------------------------------------------------

  function automatic line_addr_t random_line(kd_tb_random random, line_addr_t base);
    return base + line_addr_t'(random.below(1 << 20));
  endfunction

  function automatic void shared_lines(kd_tb_random random, ref line_addr_t lines[$]);
    for (int unsigned count = 0; count < 48; count++) begin
      lines.push_back(random_line(random, SharedBase));
    end
    for (int unsigned tag = 1; tag <= L2_WAYS + 4; tag++) begin
      lines.push_back(line_in_set(1 % SLICES, 3 % L2_SETS, 64'h40 + tag));
    end
  endfunction

  function automatic void private_lines(int unsigned core, ref line_addr_t lines[$]);
    for (int unsigned count = 0; count < 32; count++) begin
      lines.push_back(PrivateBase + line_addr_t'(core * 'h1000 + count * 7));
    end
  endfunction

  function automatic void start_mix(line_addr_t shared[$], line_addr_t inputs[$],
                                    int unsigned requests, int unsigned stream_base);
    for (int unsigned core = 0; core < CORES; core++) begin
      kd_tb_mix_stream stream;
      stream                = new(random_for(stream_base + core), requests);
      stream.atomic_percent = env.atomic_percent;
      stream.shared_lines   = shared;
      stream.input_lines    = inputs;
      private_lines(core, stream.private_lines);
      env.streams[core] = stream;
    end
  endfunction

  function automatic void all_lines(line_addr_t shared[$], ref line_addr_t lines[$]);
    lines = shared;
    for (int unsigned core = 0; core < CORES; core++) begin
      private_lines(core, lines);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  // Two kernels of random traffic. Between them the host writes input lines
  // that no cache holds, and the second kernel reads them.
  task automatic test_mix(int unsigned requests);
    kd_tb_random random;
    line_addr_t  shared    [$];
    line_addr_t  inputs    [$];
    line_addr_t  lines     [$];
    line_addr_t  host_line;

    random = random_for(1);
    shared_lines(random, shared);
    start_mix(shared, inputs, requests, 100);
    wait_idle("kernel 1");

    for (int unsigned count = 0; count < 16; count++) begin
      host_line = HostBase + line_addr_t'(count * 5);
      env.model.host_write(host_line, random.line_data(), random.store_mask(), env.cycle);
      inputs.push_back(host_line);
    end

    start_mix(shared, inputs, requests, 200);
    wait_idle("kernel 2");
    all_lines(shared, lines);
    foreach (inputs[position]) begin
      lines.push_back(inputs[position]);
    end
    audit(lines);

    require("loads checked", env.loads_checked, CORES * requests / 2);
    require("stores answered", env.stores_answered, CORES * requests / 4);
    require("fences answered", env.fences_answered, 2 * CORES);
  endtask

  // A few lines in one L2 set and one L1 set, stored and loaded by every core
  task automatic test_conflict(int unsigned requests);
    line_addr_t lines[$];
    line_addr_t near;

    near = line_in_set(0, 7 % L2_SETS, 64'h21);
    lines = '{
        near,
        line_in_set(0, 7 % L2_SETS, 64'h22),
        near + line_addr_t'(1 << L1_SET_W),
        SharedBase + 'h77
    };
    for (int unsigned core = 0; core < CORES; core++) begin
      kd_tb_conflict_stream stream;
      stream              = new(random_for(300 + core), requests, core);
      stream.shared_lines = lines;
      env.streams[core]   = stream;
    end
    wait_idle("conflict traffic");
    audit(lines);

    require("loads checked", env.loads_checked, CORES * requests / 3);
    require("stores answered", env.stores_answered, CORES * requests / 4);
  endtask

  // Partial stores to more lines of one set than it has ways
  task automatic test_evict();
    kd_tb_random random;
    line_addr_t  first       [    $];
    line_addr_t  second      [    $];
    line_addr_t  lines       [    $];
    kd_tb_op_t   ops         [CORES] [$];
    byte_mask_t  mask;
    int unsigned single_half;
    int unsigned lines_count;
    int unsigned written;

    random      = random_for(2);
    lines_count = 2 * L2_WAYS + 4;
    single_half = 0;
    for (int unsigned tag = 0; tag < lines_count; tag++) begin
      first.push_back(line_in_set(1 % SLICES, 5 % L2_SETS, 64'h100 + tag));
      second.push_back(line_in_set(1 % SLICES, 5 % L2_SETS, 64'h200 + tag));
    end

    // Lower half only, upper half only, or both halves, never empty
    foreach (first[position]) begin
      for (int unsigned store = 0; store < 2; store++) begin
        mask = random.next64() & random.next64();
        case (position % 3)
          0:       mask[LINE_BYTES-1:LINE_BYTES/2] = '0;
          1:       mask[LINE_BYTES/2-1:0] = '0;
          default: ;
        endcase
        if (mask == '0) begin
          mask[(position%3==1)?LINE_BYTES-1 : 0] = 1'b1;
        end
        ops[position%CORES].push_back(store_op(first[position], SCOPE_WG, mask, random.line_data()
                                      ));
      end
      if (position % 3 != 2) begin
        single_half++;
      end
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, ops[core]);
    end
    wait_idle("partial stores");
    fence_all(FENCE_REL);

    // Other cores read the lines back, then a second group evicts the rest
    for (int unsigned core = 0; core < CORES; core++) begin
      ops[core].delete();
      foreach (first[position]) begin
        if (position % CORES != core) begin
          ops[core].push_back(load_op(first[position], SCOPE_DEV));
        end
      end
      set_queue(core, ops[core]);
    end
    wait_idle("read back");

    for (int unsigned core = 0; core < CORES; core++) begin
      ops[core].delete();
    end
    foreach (second[position]) begin
      ops[position%CORES].push_back(
          store_op(second[position], SCOPE_DEV, random.store_mask(), random.line_data()));
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, ops[core]);
    end
    wait_idle("second group");

    lines = first;
    foreach (second[position]) begin
      lines.push_back(second[position]);
    end
    audit(lines);

    written = 0;
    foreach (first[position]) begin
      written += env.lines_written.exists(first[position]);
    end
    // A set keeps at most L2_WAYS lines, whatever the replacement order
    require("first group written back", written, int'(lines_count) - int'(L2_WAYS));
    require("single-beat writes", env.single_beat_writes, int'(single_half) - int'(L2_WAYS));
    require("loads checked", env.loads_checked, 2 * CORES * lines_count);
  endtask

  // Reset twice in mid-traffic, with a request waiting when ready rises
  task automatic test_reset(int unsigned requests);
    kd_tb_random random;
    line_addr_t  shared [$];
    line_addr_t  inputs [$];
    line_addr_t  lines  [$];

    random = random_for(3);
    shared_lines(random, shared);
    for (int unsigned round = 0; round < 2; round++) begin
      start_mix(shared, inputs, requests, 400 + round * 10);
      repeat (requests / 2 + random.below(requests / 2)) @(negedge clk_i);
      if (env.idle()) begin
        env.fail("traffic finished before the reset");
      end
      env.hold_in_reset = 1'b1;
      start_mix(shared, inputs, requests, 500 + round * 10);
      apply_reset();
      env.hold_in_reset = 1'b0;
      wait_idle($sformatf("traffic after reset %0d", round));
    end
    all_lines(shared, lines);
    audit(lines);

    require("loads checked", env.loads_checked, CORES * requests);
  endtask

  // Use case 1: device-scope loads that hit in the L2
  task automatic test_hit_bandwidth(int unsigned window);
    kd_tb_op_t        ops  [CORES] [$];
    kd_tb_pool_stream pools[CORES];
    real              rate;

    for (int unsigned line = 0; line < PoolLines; line++) begin
      ops[line%CORES].push_back(load_op(PoolBase + line_addr_t'(line), SCOPE_DEV));
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, ops[core]);
    end
    wait_idle("warm-up");

    for (int unsigned core = 0; core < CORES; core++) begin
      pools[core]       = new(random_for(600 + core), PoolBase, PoolLines, SCOPE_DEV);
      env.streams[core] = pools[core];
    end
    repeat (200) @(negedge clk_i);
    env.measuring = 1'b1;
    repeat (window) @(negedge clk_i);
    env.measuring = 1'b0;
    foreach (pools[core]) begin
      pools[core].stop = 1'b1;
    end
    wait_idle("hit stream");

    rate = real'(env.window_loads) / real'(env.window_cycles);
    $display("use case 1: %0.3f lines per cycle over %0d cycles (target %0.1f)", rate,
             env.window_cycles, HitTarget);
    require("loads checked", env.loads_checked, env.window_loads);
    if (CORES == 8 && rate < HitTarget) begin
      env.fail($sformatf("use case 1: %0.3f lines per cycle, below %0.1f", rate, HitTarget));
    end
  endtask

  // Line address bits a, a + 1, a + SET_BITS and a + SET_BITS + 1. In the
  // full build both their slice fold and their tag fold are zero, so XORing
  // them into a line keeps its home slice and L2 set.
  function automatic line_addr_t fold_free_bits(int unsigned lsb);
    return (line_addr_t'(3) << lsb) | (line_addr_t'(3) << (lsb + SET_BITS));
  endfunction

  // Stream bases that meet in one slice and set at every step
  function automatic line_addr_t aligned_base(int unsigned core);
    line_addr_t base;
    base = AlignedBase;
    for (int unsigned position = 0; position < $clog2(CORES); position++) begin
      if (((core >> position) & 1) != 0) begin
        base ^= fold_free_bits(AlignedBit + position);
      end
    end
    return base;
  endfunction

  // Every step issued by the aligned streams, checked against the address map
  function automatic void check_aligned(line_addr_t bases[CORES], kd_tb_sweep_stream sweeps[CORES]);
    longint      issued     [CORES];
    longint      longest;
    int          first;
    int unsigned slice;
    int unsigned set;
    int unsigned line_slice;
    int unsigned line_set;

    longest = 0;
    for (int unsigned core = 0; core < CORES; core++) begin
      issued[core] = longint'(sweeps[core].addr - bases[core]);
      longest      = (issued[core] > longest) ? issued[core] : longest;
      for (int unsigned other = 0; other < core; other++) begin
        if (bases[other] == bases[core]) begin
          env.fail($sformatf("aligned streams: cores %0d and %0d share a base", other, core));
        end
      end
    end
    for (longint step = 0; step < longest; step++) begin
      first = -1;
      for (int unsigned core = 0; core < CORES; core++) begin
        if (step >= issued[core]) begin
          continue;
        end
        line_slice = slice_of_line(bases[core] + line_addr_t'(step));
        line_set   = set_of_line(bases[core] + line_addr_t'(step));
        if (first < 0) begin
          first = core;
          slice = line_slice;
          set   = line_set;
        end else if (line_slice != slice || line_set != set) begin
          env.fail($sformatf(
                   "aligned streams: step %0d, core %0d in slice %0d set %0d, core %0d in slice %0d set %0d",
                   step,
                   core,
                   line_slice,
                   line_set,
                   first,
                   slice,
                   set
                   ));
        end
      end
    end
    $display("aligned streams: %0d steps in one slice and set", longest);
    require("aligned steps", longest, 1);
  endfunction

  // Use case 2: streaming misses, measured on the R channels
  task automatic test_stream(int unsigned window, bit measure);
    kd_tb_sweep_stream sweeps     [CORES];
    line_addr_t        bases      [CORES];
    real               busy;
    real               lowest;
    kd_scope_e         scope;
    string             scope_name;
    int unsigned       stagger;
    bit                aligned;

    scope = SCOPE_WG;
    if ($value$plusargs("stream_scope=%s", scope_name) && scope_name == "device") begin
      scope = SCOPE_DEV;
    end
    // The set fold spreads bases a multiple of the set count apart over
    // slices and sets, so aligned streams take their bases from fold-free bits
    if (!$value$plusargs("stagger=%d", stagger)) begin
      stagger = 0;
    end
    aligned = $test$plusargs("aligned");
    for (int unsigned core = 0; core < CORES; core++) begin
      if (aligned) begin
        bases[core] = aligned_base(core);
      end else begin
        bases[core] = SweepBase + line_addr_t'(core) * SweepStride + line_addr_t'(core * stagger);
      end
      sweeps[core]      = new(bases[core], scope);
      env.streams[core] = sweeps[core];
    end
    repeat (2000) @(negedge clk_i);
    env.measuring = 1'b1;
    repeat (window) @(negedge clk_i);
    env.measuring = 1'b0;
    foreach (sweeps[core]) begin
      sweeps[core].stop = 1'b1;
    end
    wait_idle("streaming misses");

    $display("use case 2: %s loads, %s, %0.1f in flight per core, peak %0d of %0d allowed",
             scope.name(), aligned ? "aligned bases" : $sformatf("stagger %0d lines", stagger),
             real'(env.window_loads_open) / real'(env.window_cycles) / real'(CORES),
             env.window_outstanding_peak, env.outstanding_limit);
    foreach (bases[core]) begin
      $display("use case 2: core %0d base 0x%09h, slice %0d set %0d", core, bases[core],
               slice_of_line(bases[core]), set_of_line(bases[core]));
    end
    lowest = 1.0;
    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      busy = real'(env.window_read_beats[slice]) / real'(env.window_cycles);
      $display("use case 2: port %0d read data busy %0.1f %%, %0.1f reads in flight", slice,
               100.0 * busy, real'(env.window_reads_open[slice]) / real'(env.window_cycles));
      if (busy < lowest) begin
        lowest = busy;
      end
    end
    if (aligned) begin
      check_aligned(bases, sweeps);
    end
    require("loads checked", env.loads_checked, env.window_cycles / (measure ? 1 : 4));
    if (measure && CORES == 8 && lowest < BusyTarget) begin
      env.fail($sformatf(
               "use case 2: %0.1f %% busy on the slowest port, below %0.0f %%",
               100.0 * lowest,
               100.0 * BusyTarget
               ));
    end
  endtask

  // Lines that differ only in address bits 7:6 must not alias
  task automatic test_low_bits();
    kd_tb_random random;
    line_addr_t  lines  [    $];
    kd_tb_op_t   ops    [CORES] [$];
    line_addr_t  base;

    random = random_for(4);
    for (int unsigned group = 0; group < 8; group++) begin
      base = random_line(random, SharedBase) & ~line_addr_t'(3);
      for (int unsigned low = 0; low < 4; low++) begin
        lines.push_back(base | line_addr_t'(low));
      end
    end
    foreach (lines[position]) begin
      ops[position%CORES].push_back(store_op(lines[position], SCOPE_DEV, '1, random.line_data()));
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, ops[core]);
    end
    wait_idle("full-line stores");
    audit(lines);

    for (int unsigned core = 0; core < CORES; core++) begin
      ops[core].delete();
    end
    foreach (lines[position]) begin
      ops[(position+1)%CORES].push_back(
          store_op(lines[position], SCOPE_WG, random.store_mask(), random.line_data()));
    end
    for (int unsigned core = 0; core < CORES; core++) begin
      set_queue(core, ops[core]);
    end
    wait_idle("partial stores");
    audit(lines);

    require("loads checked", env.loads_checked, 4 * CORES * lines.size());
  endtask

  // Pairs of cores pass data through a flag with device fences
  task automatic test_message(int unsigned rounds);
    kd_tb_consumer_stream consumers [Pairs];
    int unsigned          handovers;

    for (int unsigned pair = 0; pair < CORES / 2; pair++) begin
      kd_tb_producer_stream producer;
      line_addr_t           flag;
      flag              = SharedBase + line_addr_t'('h8000 + pair);
      producer          = new(random_for(700 + pair), flag, pair, rounds);
      consumers[pair]   = new(flag, pair, rounds);
      producer.consumer = consumers[pair];
      for (int unsigned line = 0; line < 4; line++) begin
        producer.data_lines.push_back(SharedBase + line_addr_t'('h9000 + pair * 16 + line * 3));
      end
      consumers[pair].data_lines = producer.data_lines;
      env.streams[2*pair]        = producer;
      env.streams[2*pair+1]      = consumers[pair];
    end
    wait_idle("message passing");

    handovers = 0;
    for (int unsigned pair = 0; pair < CORES / 2; pair++) begin
      handovers += consumers[pair].handovers;
    end
    require("handovers seen", handovers, CORES / 2);
    require("loads checked", env.loads_checked, handovers * 8);
  endtask

  // Loads only, with read errors, then every line read again without them
  task automatic test_read_errors(int unsigned requests);
    kd_tb_random random;
    line_addr_t  shared [$];
    line_addr_t  inputs [$];
    line_addr_t  lines  [$];

    random                 = random_for(5);
    env.read_error_percent = 10;
    env.errors_expected    = 1'b1;
    shared_lines(random, shared);
    start_mix(shared, inputs, requests, 800);
    for (int unsigned core = 0; core < CORES; core++) begin
      kd_tb_mix_stream stream;
      $cast(stream, env.streams[core]);
      stream.store_percent = 0;
      stream.fence_percent = 5;
    end
    wait_idle("loads with read errors");

    env.read_error_percent = 0;
    env.errors_expected    = 1'b0;
    all_lines(shared, lines);
    audit(lines);

    require("load errors", env.load_errors, CORES * requests / 50);
    require("loads checked", env.loads_checked, CORES * requests / 2);
  endtask

  // Identifier, busy flag around reset, and an unmapped address
  task automatic test_apb();
    logic [APB_DATA_W-1:0] data;
    logic                  slverr;

    apb_read(CSR_ID, data, slverr);
    $display("ID 0x%08h", data);
    if (slverr || data != CSR_ID_VALUE) begin
      env.fail($sformatf("ID reads 0x%08h slverr %0d, expected 0x%08h", data, slverr, CSR_ID_VALUE
               ));
    end

    apply_reset(1'b1);
    apb_read(CSR_STATUS, data, slverr);
    if (slverr || data != '0) begin
      env.fail($sformatf("STATUS reads 0x%08h slverr %0d after initialization", data, slverr));
    end

    foreach (UnmappedAddresses[position]) begin
      apb_read(UnmappedAddresses[position], data, slverr);
      if (!slverr || data != '0) begin
        env.fail($sformatf(
                 "unmapped 0x%03h reads 0x%08h slverr %0d, expected zero with PSLVERR",
                 UnmappedAddresses[position],
                 data,
                 slverr
                 ));
      end
    end
  endtask

  `include "tb_kd_top_directed.svh"
  `include "tb_kd_top_release.svh"
  `include "tb_kd_top_acquire.svh"
  `include "tb_kd_top_atomic.svh"
  `include "tb_kd_top_allops.svh"
  `include "tb_kd_top_flow.svh"

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  initial begin
    int unsigned requests;
    int unsigned window;

    env = new();
    if (!$value$plusargs("test=%s", env.test_name)) begin
      env.test_name = "mix";
    end
    if (!$value$plusargs("seed=%s", env.seed_name)) begin
      env.seed_name = "harmattan";
    end
    env.seed = seed_of(env.seed_name);
    void'($value$plusargs("latency=%d", env.latency));
    void'($value$plusargs("write_delay=%d", env.write_delay));
    void'($value$plusargs("ready=%d", env.ready_percent));
    void'($value$plusargs("max_cycles=%d", env.max_cycles));
    void'($value$plusargs("outstanding=%d", env.outstanding_limit));
    void'($value$plusargs("atomics=%d", env.atomic_percent));
    void'($value$plusargs("far_latency=%d", env.far_latency));
    void'($value$plusargs("far_ready=%d", env.far_ready_percent));
    if (!$value$plusargs("requests=%d", requests)) begin
      requests = 2000;
    end
    if (!$value$plusargs("window=%d", window)) begin
      window = 20000;
    end
    $display("test %s, seed %s, configuration %s, latency %0d, ready %0d %%", env.test_name,
             env.seed_name, CFG_NAME, env.latency, env.ready_percent);

    // Flop and array contents start random, so reset gets a falling edge
    // before the first clock edge. The environment must exist by then.
    apb_req = '0;
    rst_ni  = 1'b1;
    #1ps rst_ni = 1'b0;

    apply_reset();

    case (env.test_name)
      "mix":                 test_mix(requests);
      "conflict":            test_conflict(requests);
      "evict":               test_evict();
      "reset":               test_reset(requests);
      "uc1":                 test_hit_bandwidth(window);
      "uc2":                 test_stream(window, 1'b1);
      "uc2_bp":              test_stream(window, 1'b0);
      "low_bits":            test_low_bits();
      "message":             test_message(requests / 20);
      "read_errors":         test_read_errors(requests);
      "apb":                 test_apb();
      "stale_copy":          test_stale_copy(8);
      "error_reload":        test_error_reload(6);
      "store_read_error":    test_store_read_error(4);
      "fill_store_sweep":    test_fill_store_sweep(12);
      "load_store_adjacent": test_load_store_adjacent(18);
      default: begin
        bit found;
        run_release_test(env.test_name, found);
        if (!found) begin
          run_acquire_test(env.test_name, found);
        end
        if (!found) begin
          run_atomic_test(env.test_name, found);
        end
        if (!found) begin
          run_allops_test(env.test_name, requests, found);
        end
        if (!found) begin
          run_flow_test(env.test_name, found);
        end
        if (!found) begin
          env.fail($sformatf("unknown test %s", env.test_name));
        end
      end
    endcase

    $display("%0d cycles, %0d loads checked, %0d stores, %0d fences", env.cycle, env.loads_checked,
             env.stores_answered, env.fences_answered);
    $display("%0d fences answered ahead of earlier requests", env.fences_overtaken);
    $display("%0d bursts read, %0d beats and %0d bytes written", env.read_bursts, env.write_beats,
             env.bytes_written);
    $display("%0d reads met a write of their line, %0d of %0d written bytes returned new",
             env.race_reads, env.race_new, env.race_bytes);
    $display("%0d atomics answered, %0d with err, %0d malformed, %0d far requests, %0d far errors",
             env.atomics_answered, env.atomic_errors, env.malformed_answered, env.far_requests,
             env.far_errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
