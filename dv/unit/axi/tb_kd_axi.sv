// ============================================================================
// tb_kd_axi.sv
// Self-checking testbench of kd_axi
// ============================================================================

module tb_kd_axi;
  import kd_pkg::*;
  import tb_axi_pkg::*;

  localparam int unsigned PoolLines = 24;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned HalfBytes = LINE_BYTES / 2;

  logic       clk_i;
  logic       rst_ni;

  // ----------------------------------------------------------------------------
  // Device under test and memory
  // ----------------------------------------------------------------------------

  logic       rd_req_valid;
  logic       rd_req_ready;
  kd_rd_req_t rd_req;
  logic       fill_valid;
  logic       fill_ready;
  kd_fill_t   fill;
  logic       rd_err_valid;
  mshr_id_t   rd_err_id;
  logic       wr_req_valid;
  logic       wr_req_ready;
  kd_wr_req_t wr_req;
  logic       wr_rsp_valid;
  kd_wr_rsp_t wr_rsp;
  logic       aw_valid;
  logic       aw_ready;
  kd_axi_aw_t aw;
  logic       w_valid;
  logic       w_ready;
  kd_axi_w_t  w;
  logic       b_valid;
  logic       b_ready;
  kd_axi_b_t  b;
  logic       ar_valid;
  logic       ar_ready;
  kd_axi_ar_t ar;
  logic       r_valid;
  logic       r_ready;
  kd_axi_r_t  r;

  kd_axi u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_ready_o  (rd_req_ready),
    .rd_req_i        (rd_req),
    .fill_valid_o    (fill_valid),
    .fill_ready_i    (fill_ready),
    .fill_o          (fill),
    .rd_err_valid_o  (rd_err_valid),
    .rd_err_id_o     (rd_err_id),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_ready_o  (wr_req_ready),
    .wr_req_i        (wr_req),
    .wr_rsp_valid_o  (wr_rsp_valid),
    .wr_rsp_o        (wr_rsp),
    .m_axi_aw_valid_o(aw_valid),
    .m_axi_aw_ready_i(aw_ready),
    .m_axi_aw_o      (aw),
    .m_axi_w_valid_o (w_valid),
    .m_axi_w_ready_i (w_ready),
    .m_axi_w_o       (w),
    .m_axi_b_valid_i (b_valid),
    .m_axi_b_ready_o (b_ready),
    .m_axi_b_i       (b),
    .m_axi_ar_valid_o(ar_valid),
    .m_axi_ar_ready_i(ar_ready),
    .m_axi_ar_o      (ar),
    .m_axi_r_valid_i (r_valid),
    .m_axi_r_ready_o (r_ready),
    .m_axi_r_i       (r)
  );

  tb_axi_mem u_mem (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .aw_valid_i(aw_valid),
    .aw_ready_o(aw_ready),
    .aw_i      (aw),
    .w_valid_i (w_valid),
    .w_ready_o (w_ready),
    .w_i       (w),
    .b_valid_o (b_valid),
    .b_ready_i (b_ready),
    .b_o       (b),
    .ar_valid_i(ar_valid),
    .ar_ready_o(ar_ready),
    .ar_i      (ar),
    .r_valid_o (r_valid),
    .r_ready_i (r_ready),
    .r_o       (r)
  );

  // ----------------------------------------------------------------------------
  // Clock, reset, knobs
  // ----------------------------------------------------------------------------

  int unsigned errors;
  int unsigned target_reads;
  int unsigned target_writes;
  int unsigned fill_ready_pct;
  int unsigned issue_pct;
  int unsigned seed;
  longint      cycle;

  line_addr_t  pool           [PoolLines];

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = !clk_i;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("reads=%d", target_reads)) target_reads = 2000;
    if (!$value$plusargs("writes=%d", target_writes)) target_writes = 2000;
    if (!$value$plusargs("fill_ready_pct=%d", fill_ready_pct)) fill_ready_pct = 60;
    if (!$value$plusargs("issue_pct=%d", issue_pct)) issue_pct = 60;
    void'($urandom(seed));
    errors = 0;
    for (int unsigned i = 0; i < PoolLines; i++) begin
      pool[i] = line_addr_t'({$urandom(), $urandom()});
    end
    // Start high so the reset has an edge whatever the random initial state
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
  end

  function automatic void fail(string message);
    errors++;
    $display("%t ERROR: %s", $time, message);
  endfunction

  function automatic logic chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ----------------------------------------------------------------------------
  // Reference memory
  // ----------------------------------------------------------------------------

  line_data_t ref_mem[line_addr_t];

  function automatic line_data_t ref_line(line_addr_t line);
    return ref_mem.exists(line) ? ref_mem[line] : initial_line(line);
  endfunction

  // ----------------------------------------------------------------------------
  // Reads
  // ----------------------------------------------------------------------------

  logic        rd_busy     [L2_MSHRS];
  line_addr_t  rd_line     [L2_MSHRS];
  logic        fill_known  [L2_MSHRS];
  read_rec_t   fill_expect [L2_MSHRS];
  int unsigned reads_sent;
  int unsigned fills_seen;
  int unsigned fills_err;
  int unsigned r_ready_low;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_req_valid <= 1'b0;
      rd_req       <= '0;
      fill_ready   <= 1'b0;
      reads_sent  = 0;
      fills_seen  = 0;
      fills_err   = 0;
      r_ready_low = 0;
      foreach (rd_busy[i]) begin
        rd_busy[i]    = 1'b0;
        fill_known[i] = 1'b0;
      end
    end else begin
      // Request accepted
      if (rd_req_valid && rd_req_ready) begin
        rd_busy[rd_req.id] = 1'b1;
        rd_line[rd_req.id] = rd_req.addr;
        reads_sent++;
        rd_req_valid <= 1'b0;
      end

      // Next request on a free ID
      if (!(rd_req_valid && !rd_req_ready) && reads_sent < target_reads && chance(issue_pct)) begin
        automatic int unsigned free_ids[$];
        foreach (rd_busy[i]) if (!rd_busy[i]) free_ids.push_back(i);
        if (free_ids.size() != 0) begin
          rd_req_valid <= 1'b1;
          rd_req.id    <= mshr_id_t'(free_ids[$urandom_range(free_ids.size()-1)]);
          rd_req.addr  <= pool[$urandom_range(PoolLines-1)];
        end
      end

      // What the memory will send back, learnt at its AR handshake
      while (u_mem.read_log.size() != 0) begin
        read_rec_t rec;
        rec = u_mem.read_log.pop_front();
        if (rec.id >= L2_MSHRS || !rd_busy[rec.id]) fail($sformatf("AR with idle id %0d", rec.id));
        else if (rec.line != rd_line[rec.id])
          fail($sformatf("AR id %0d line %h, asked %h", rec.id, rec.line, rd_line[rec.id]));
        else if (fill_known[rec.id]) fail($sformatf("second AR for id %0d", rec.id));
        else begin
          fill_known[rec.id]  = 1'b1;
          fill_expect[rec.id] = rec;
        end
      end

      // Fill
      if (fill_valid && fill_ready) begin
        if (!fill_known[fill.id]) begin
          fail($sformatf("fill for id %0d with no read", fill.id));
        end else begin
          if (fill.data != fill_expect[fill.id].data)
            fail($sformatf("fill id %0d data wrong", fill.id));
          if (fill.err != fill_expect[fill.id].err)
            fail($sformatf(
                 "fill id %0d err %0b, expected %0b", fill.id, fill.err, fill_expect[fill.id].err));
          if (fill.err) fills_err++;
        end
        fill_known[fill.id] = 1'b0;
        rd_busy[fill.id]    = 1'b0;
        fills_seen++;
      end
      fill_ready <= chance(fill_ready_pct);

      if (!r_ready && cycle > 2) r_ready_low++;
      if (!b_ready && cycle > 2) fail("BREADY low out of reset");
    end
  end

  // ----------------------------------------------------------------------------
  // Read error reports
  // ----------------------------------------------------------------------------

  // One report per failing read, in the cycle after its first failing beat
  logic        bad_beat_seen[L2_MSHRS];
  logic        err_due;
  mshr_id_t    err_due_id;
  int unsigned err_reports;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      err_due    <= 1'b0;
      err_due_id <= '0;
      err_reports = 0;
      foreach (bad_beat_seen[i]) bad_beat_seen[i] = 1'b0;
    end else begin
      if (rd_err_valid != err_due || (err_due && rd_err_id != err_due_id)) begin
        fail($sformatf(
             "read error report %0b id %0d, expected %0b id %0d",
             rd_err_valid,
             rd_err_id,
             err_due,
             err_due_id
             ));
      end
      err_reports += 32'(rd_err_valid);
      err_due    <= 1'b0;
      err_due_id <= mshr_id_t'(r.id);
      if (r_valid && r_ready) begin
        err_due <= (r.resp != AXI_RESP_OKAY) && !bad_beat_seen[mshr_id_t'(r.id)];
        bad_beat_seen[r.id] = !r.last && (bad_beat_seen[r.id] || r.resp != AXI_RESP_OKAY);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Writes
  // ----------------------------------------------------------------------------

  logic        wr_busy     [ WB_ENTRIES];
  logic        wr_seen     [ WB_ENTRIES];
  kd_wr_req_t  wr_sent     [ WB_ENTRIES];
  logic        line_busy   [line_addr_t];
  int unsigned writes_sent;
  int unsigned rsps_seen;

  function automatic byte_mask_t random_strobes();
    byte_mask_t mask;
    case ($urandom_range(
        4
    ))
      0:       mask = '1;
      1:       mask = byte_mask_t'({$urandom(), $urandom()}) & byte_mask_t'({HalfBytes{1'b1}});
      2:       mask = byte_mask_t'({$urandom(), $urandom()}) & ~byte_mask_t'({HalfBytes{1'b1}});
      3:       mask = byte_mask_t'({$urandom(), $urandom()});
      default: mask = byte_mask_t'(1) << $urandom_range(LINE_BYTES - 1);
    endcase
    if (mask == '0) mask = byte_mask_t'(1) << $urandom_range(LINE_BYTES - 1);
    return mask;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_req_valid <= 1'b0;
      wr_req       <= '0;
      writes_sent = 0;
      rsps_seen   = 0;
      foreach (wr_busy[i]) begin
        wr_busy[i] = 1'b0;
        wr_seen[i] = 1'b0;
      end
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        wr_busy[wr_req.id]     = 1'b1;
        wr_sent[wr_req.id]     = wr_req;
        line_busy[wr_req.addr] = 1'b1;
        writes_sent++;
        wr_req_valid <= 1'b0;
      end

      // Next write on a free ID to a line with no write in flight
      if (!(wr_req_valid && !wr_req_ready) && writes_sent < target_writes && chance(
              issue_pct
          )) begin
        automatic int unsigned free_ids[$];
        line_addr_t            line;
        foreach (wr_busy[i]) if (!wr_busy[i]) free_ids.push_back(i);
        line = pool[$urandom_range(PoolLines-1)];
        if (free_ids.size() != 0 && !line_busy.exists(line)) begin
          line_data_t data;
          for (int unsigned word = 0; word < LINE_W / 32; word++) data[word*32+:32] = $urandom();
          wr_req_valid <= 1'b1;
          wr_req.id    <= wb_id_t'(free_ids[$urandom_range(free_ids.size()-1)]);
          wr_req.addr  <= line;
          wr_req.data  <= data;
          wr_req.strb  <= random_strobes();
        end
      end

      // Each write as the memory saw it
      while (u_mem.write_log.size() != 0) begin
        write_rec_t rec;
        kd_wr_req_t sent;
        rec  = u_mem.write_log.pop_front();
        sent = wr_sent[rec.id];
        if (rec.id >= WB_ENTRIES || !wr_busy[rec.id] || wr_seen[rec.id]) begin
          fail($sformatf("write with unexpected id %0d", rec.id));
        end else begin
          line_data_t value;
          wr_seen[rec.id] = 1'b1;
          if (rec.line != sent.addr)
            fail($sformatf("write id %0d line %h, sent %h", rec.id, rec.line, sent.addr));
          if (rec.mask != sent.strb)
            fail($sformatf("write id %0d strobes %h, sent %h", rec.id, rec.mask, sent.strb));
          value = ref_line(sent.addr);
          for (int unsigned b = 0; b < LINE_BYTES; b++) begin
            if (sent.strb[b]) begin
              if (rec.data[b*8+:8] != sent.data[b*8+:8])
                fail($sformatf("write id %0d byte %0d wrong", rec.id, b));
              value[b*8+:8] = sent.data[b*8+:8];
            end
          end
          ref_mem[sent.addr] = value;
        end
      end

      // One response pulse per B, in B order
      if (wr_rsp_valid) begin
        if (u_mem.resp_log.size() == 0) begin
          fail("write response with no B");
        end else begin
          resp_rec_t rec;
          rec = u_mem.resp_log.pop_front();
          if (wr_rsp.id != wb_id_t'(rec.id) || wr_rsp.err != rec.err)
            fail($sformatf(
                 "write response %0d/%0b, B was %0d/%0b", wr_rsp.id, wr_rsp.err, rec.id, rec.err));
          if (!wr_seen[wr_rsp.id])
            fail($sformatf("response for id %0d before its write", wr_rsp.id));
          line_busy.delete(wr_sent[wr_rsp.id].addr);
          wr_busy[wr_rsp.id] = 1'b0;
          wr_seen[wr_rsp.id] = 1'b0;
        end
        rsps_seen++;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // End of test
  // ----------------------------------------------------------------------------

  initial begin
    wait (rst_ni);
    while (!(fills_seen == target_reads && rsps_seen == target_writes && u_mem.idle())) begin
      @(posedge clk_i);
      if (cycle > WatchdogCycles) begin
        fail($sformatf(
             "watchdog: %0d/%0d fills, %0d/%0d write responses",
             fills_seen,
             target_reads,
             rsps_seen,
             target_writes
             ));
        break;
      end
    end
    repeat (20) @(posedge clk_i);

    foreach (pool[i]) begin
      if (u_mem.read_line(pool[i]) != ref_line(pool[i]))
        fail($sformatf("memory line %h differs from model", pool[i]));
    end
    if (u_mem.resp_log.size() != 0 || u_mem.read_log.size() != 0) fail("memory records left over");
    if (wr_rsp_valid || fill_valid) fail("activity after the last response");

    // The run must have reached the cases it exists for
    if (u_mem.interleaved_beats == 0) fail("no interleaved read data");
    if (r_ready_low == 0) fail("RREADY never lowered");
    if (fills_err == 0 || fills_err == fills_seen) fail("fill errors not mixed");
    if (err_reports != fills_err)
      fail($sformatf("%0d read error reports for %0d fills with err", err_reports, fills_err));
    if (u_mem.one_beat_lower == 0 || u_mem.one_beat_upper == 0 || u_mem.two_beat_writes == 0)
      fail("write burst shapes not all seen");
    errors += u_mem.errors;

    $display("fills %0d (%0d with err), writes %0d, interleaved %0d, RREADY low %0d cycles",
             fills_seen, fills_err, rsps_seen, u_mem.interleaved_beats, r_ready_low);
    $display("bursts: two-beat %0d, lower %0d, upper %0d, W before AW %0d", u_mem.two_beat_writes,
             u_mem.one_beat_lower, u_mem.one_beat_upper, u_mem.w_before_aw);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
