// ============================================================================
// tb_kd_ref.sv
// Reference model checks of atomics, failed stores and the write log
// ============================================================================

module tb_kd_ref
  import kd_pkg::*;
  import kd_ref_pkg::*;
;

  localparam line_addr_t Line = line_addr_t'(34'h0_0001_2345);
  localparam line_addr_t Spare = line_addr_t'(34'h0_0001_2346);
  localparam line_addr_t Flushed = line_addr_t'(34'h0_0001_2347);
  localparam int Other = (CORES > 1) ? 1 : 0;

  kd_ref_memory memory;
  kd_ref_model  model;
  int unsigned  checks;
  int unsigned  failures;
  int           cycle;

  function automatic void expect_verdict(string what, string verdict, bit legal);
    checks++;
    if ((verdict == "") != legal) begin
      failures++;
      $display("FAIL %s: %s, expected %s", what, (verdict == "") ? "accepted" : verdict,
               legal ? "accepted" : "refused");
    end else begin
      $display("ok   %s: %s", what, (verdict == "") ? "accepted" : "refused");
    end
  endfunction

  // A device load of core Other that returns the line with word 0 replaced
  function automatic void load_word(string what, amo_data_t word, bit legal);
    line_data_t data;
    cycle += 2;
    data       = memory.read(Line);
    data[63:0] = word;
    model.load_accept(Other, cycle - 1);
    expect_verdict(what, model.load_check(Other, Line, SCOPE_DEV, cycle - 1, cycle, data), legal);
  endfunction

  initial begin
    kd_ref_store first;
    kd_ref_store second;
    kd_ref_store dropped;
    kd_ref_store failing;
    kd_ref_store settled;
    kd_ref_store older;
    kd_ref_store shared;
    kd_ref_store plain;
    kd_ref_store maximum;
    kd_ref_store newest;
    int          flushed_at;
    amo_data_t   old;
    line_data_t  data;
    line_data_t  stored;

    memory   = new();
    model    = new(memory);
    checks   = 0;
    failures = 0;
    cycle    = 10;
    data     = memory.read(Line);
    old      = data[63:0];

    // A store answered with err after a load of its core on its line was
    // checked. A later load of the core may return the old bytes again.
    stored   = ~memory.read(Spare);
    failing  = model.store_accept(0, Spare, byte_mask_t'(8'hff) << 24, stored, cycle, SCOPE_DEV);
    cycle += 2;
    model.load_accept(0, cycle - 1);
    expect_verdict("other word while the store is open", model.load_check(
                   0, Spare, SCOPE_DEV, cycle - 1, cycle, memory.read(Spare), byte_mask_t'(8'hff)),
                   1'b1);
    model.store_drop(0, failing, Spare, failing.accepted);
    cycle += 2;
    model.load_accept(0, cycle - 1);
    expect_verdict(
        "old bytes after the own store failed", model.load_check(
        0, Spare, SCOPE_DEV, cycle - 1, cycle, memory.read(Spare), byte_mask_t'(8'hff) << 24),
        1'b1);
    cycle += 2;

    // One unanswered add: the old word, its sum, and a carry above byte 0
    void'(model.line_state(Line));
    first = model.atomic_accept(0, Line, byte_mask_t'(8'hff), 1'b0, cycle, AMO_ADD,
                                amo_data_t'(64'h0101_0101_0101_0101));
    load_word("old word before the add", old, 1'b1);
    load_word("sum of the add", old + 64'h0101_0101_0101_0101, 1'b1);
    load_word("sum with a carry into byte 1", old + 64'h0101_0101_0101_0201, 1'b1);
    load_word("byte 0 off by two", old + 64'h0101_0101_0101_0103, 1'b0);
    load_word("unrelated word", ~old, 1'b0);

    // The write log takes the result, and no other value
    cycle += 2;
    data       = memory.read(Line);
    data[63:0] = old + 64'h0101_0101_0101_0111;
    expect_verdict("write-back of another byte", model.axi_write(
                   Line, data, byte_mask_t'(8'h01), cycle), 1'b0);
    data[63:0] = old + 64'h0101_0101_0101_0101;
    expect_verdict("write-back of the sum", model.axi_write(Line, data, byte_mask_t'(8'h01), cycle),
                   1'b1);

    // A second add of a core that has seen the first one's result reads it
    cycle += 2;
    second = model.atomic_accept(Other, Line, byte_mask_t'(8'hff), 1'b0, cycle, AMO_ADD,
                                 amo_data_t'(64'h2));
    load_word("both adds", old + 64'h0101_0101_0101_0103, 1'b1);
    load_word("second add without the first", old + 64'h2, 1'b0);
    load_word("second add twice", old + 64'h0101_0101_0101_0105, 1'b0);

    // The answer fixes the first result
    cycle += 2;
    expect_verdict("answer of the first add", model.atomic_answer(
                   0,
                   first,
                   Line,
                   first.accepted,
                   cycle,
                   line_data_t'(old),
                   line_data_t'(old + 64'h0101_0101_0101_0101)
                   ), 1'b1);

    // An exchange gives its operand only
    cycle += 2;
    void'(model.atomic_accept(
        0,
        Line,
        byte_mask_t'(8'hff) << 8,
        1'b0,
        cycle,
        AMO_XCHG,
        amo_data_t'(64'h5555_6666_7777_8888)
    ));
    cycle += 2;
    data         = memory.read(Line);
    data[127:64] = 64'h5555_6666_7777_8888;
    model.load_accept(Other, cycle - 1);
    expect_verdict("operand of the exchange", model.load_check(
                   Other, Line, SCOPE_DEV, cycle - 1, cycle, data, byte_mask_t'(8'hff) << 8), 1'b1);
    data[127:64] = 64'h5454_6767_7676_8989;
    cycle += 2;
    model.load_accept(Other, cycle - 1);
    expect_verdict("other value at the exchange", model.load_check(
                   Other, Line, SCOPE_DEV, cycle - 1, cycle, data, byte_mask_t'(8'hff) << 8), 1'b0);

    // A store answered with err leaves no value behind
    cycle += 2;
    data    = '1;
    dropped = model.store_accept(0, Line, byte_mask_t'(8'hff) << 16, data, cycle, SCOPE_DEV);
    model.store_drop(0, dropped, Line, cycle);
    cycle += 2;
    model.load_accept(Other, cycle - 1);
    expect_verdict("value of a failed store", model.load_check(
                   Other, Line, SCOPE_DEV, cycle - 1, cycle, data, byte_mask_t'(8'hff) << 16),
                   1'b0);

    // Two cores store one value over an older store of one of them. The
    // write of that value may come from the other core, so the older store
    // can still follow it, while a store performed before both is settled.
    cycle += 2;
    data          = memory.read(Line);
    data[199:192] = data[199:192] ^ 8'h22;
    settled       = model.store_accept(0, Line, byte_mask_t'(1) << 24, data, cycle, SCOPE_DEV);
    cycle += 2;
    model.store_performed(settled, cycle);
    cycle += 2;
    data[199:192] = data[199:192] ^ 8'h74;
    older         = model.store_accept(Other, Line, byte_mask_t'(1) << 24, data, cycle, SCOPE_SYS);
    cycle += 2;
    data[199:192] = data[199:192] ^ 8'hce;
    void'(model.store_accept(Other, Line, byte_mask_t'(1) << 24, data, cycle, SCOPE_SYS));
    cycle += 2;
    shared = model.store_accept(0, Line, byte_mask_t'(1) << 24, data, cycle, SCOPE_DEV);
    cycle += 2;
    model.store_performed(shared, cycle);
    cycle += 2;
    expect_verdict("write of the value of both cores", model.axi_write(
                   Line, data, byte_mask_t'(1) << 24, cycle), 1'b1);
    cycle += 2;
    expect_verdict("older store of one core after it", model.axi_write(
                   Line, older.data, byte_mask_t'(1) << 24, cycle), 1'b1);
    cycle += 2;
    expect_verdict("store performed before both after it", model.axi_write(
                   Line, settled.data, byte_mask_t'(1) << 24, cycle), 1'b0);

    // A device max of core Other, accepted before a store of core 0 is
    // performed, reads that store and writes back its result. A newer store
    // performed after the flush starts hides both from every core before the
    // check, and the result in memory must still count as the later write.
    model.restart();
    cycle += 2;
    data = memory.read(Flushed);
    data[255:192] = 64'h205212f7_34db0f93;
    plain = model.store_accept(0, Flushed, byte_mask_t'(8'hff) << 24, data, cycle, SCOPE_DEV);
    cycle += 2;
    maximum = model.atomic_accept(
        Other,
        Flushed,
        byte_mask_t'(8'hff) << 24,
        1'b0,
        cycle,
        AMO_SMAX,
        amo_data_t'(64'h5cd277c3_5d998b1b)
    );
    cycle += 2;
    model.store_answer(plain, cycle);
    cycle += 2;
    stored          = data;
    stored[255:192] = 64'h5cd277c3_5d998b1b;
    expect_verdict("answer of the max", model.atomic_answer(
                   Other, maximum, Flushed, maximum.accepted, cycle, data, stored), 1'b1);
    cycle += 2;
    expect_verdict("write-back of the max", model.axi_write(
                   Flushed, stored, byte_mask_t'(8'hff) << 24, cycle), 1'b1);
    memory.write(Flushed, stored, byte_mask_t'(8'hff) << 24);
    cycle += 2;
    data[255:192] = 64'h5b6150ce_0a343cc5;
    newest = model.store_accept(0, Flushed, byte_mask_t'(8'hff) << 24, data, cycle, SCOPE_DEV);
    cycle += 2;
    flushed_at = cycle;
    cycle += 2;
    model.store_answer(newest, cycle);
    cycle += 2;
    for (int core = 0; core < CORES; core++) begin
      model.acquire_done(core, cycle);
    end
    cycle += 2;
    model.prune(model.line_state(Flushed), cycle);
    expect_verdict("flush with the max result in memory", model.flush_check(flushed_at), 1'b1);
    memory.write(Flushed, ~stored, byte_mask_t'(1) << 25);
    expect_verdict("flush with a byte no store wrote", model.flush_check(flushed_at), 1'b0);

    $display("%0d checks, %0d failed", checks, failures);
    if (failures != 0 || checks != 23) begin
      $fatal(1, "reference model checks failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
