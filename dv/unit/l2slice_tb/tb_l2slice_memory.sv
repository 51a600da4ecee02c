// ============================================================================
// tb_l2slice_memory.sv
// AXI4 memory model with random timing and write log
// ============================================================================

`include "kd_assert.svh"

module tb_l2slice_memory
  import kd_pkg::*;
  import tb_l2slice_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  slice_id_t  slice_id_i,
  input  logic       aw_valid_i,
  output logic       aw_ready_o,
  input  kd_axi_aw_t aw_i,
  input  logic       w_valid_i,
  output logic       w_ready_o,
  input  kd_axi_w_t  w_i,
  output logic       b_valid_o,
  input  logic       b_ready_i,
  output kd_axi_b_t  b_o,
  input  logic       ar_valid_i,
  output logic       ar_ready_o,
  input  kd_axi_ar_t ar_i,
  output logic       r_valid_o,
  input  logic       r_ready_i,
  output kd_axi_r_t  r_o
);

  localparam logic [3:0] CacheAttr = 4'b0011;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------

  int unsigned ar_ready_pct;
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned r_valid_pct;
  int unsigned b_valid_pct;
  int unsigned rd_lat_min;
  int unsigned rd_lat_max;
  int unsigned rresp_err_pct;
  int unsigned bresp_err_pct;
  int unsigned interleave_pct;

  initial begin
    int unsigned ready_pct;
    if (!$value$plusargs("mem_ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("ar_ready_pct=%d", ar_ready_pct)) ar_ready_pct = ready_pct;
    if (!$value$plusargs("aw_ready_pct=%d", aw_ready_pct)) aw_ready_pct = ready_pct;
    if (!$value$plusargs("w_ready_pct=%d", w_ready_pct)) w_ready_pct = ready_pct;
    if (!$value$plusargs("r_valid_pct=%d", r_valid_pct)) r_valid_pct = ready_pct;
    if (!$value$plusargs("b_valid_pct=%d", b_valid_pct)) b_valid_pct = ready_pct;
    if (!$value$plusargs("rd_lat_min=%d", rd_lat_min)) rd_lat_min = 2;
    if (!$value$plusargs("rd_lat_max=%d", rd_lat_max)) rd_lat_max = 40;
    if (!$value$plusargs("rresp_err_pct=%d", rresp_err_pct)) rresp_err_pct = 0;
    if (!$value$plusargs("bresp_err_pct=%d", bresp_err_pct)) bresp_err_pct = 0;
    if (!$value$plusargs("interleave_pct=%d", interleave_pct)) interleave_pct = 100;
  end

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic logic [1:0] error_resp(int unsigned pct);
    if (!port.errors_on || !chance(pct)) return AXI_RESP_OKAY;
    return chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  endfunction

  function automatic void fail(string message);
    model.fail({"memory port: ", message});
  endfunction

  function automatic logic traced(line_addr_t line);
    line_addr_t wanted;
    return $value$plusargs("trace_line=%h", wanted) && wanted == line;
  endfunction

  function automatic line_addr_t line_of_addr(paddr_t addr);
    return addr[PADDR_W-1:OFFSET_W];
  endfunction

  // --------------------------------------------------------------------------
  // Protocol rules
  // --------------------------------------------------------------------------

  `KD_ASSERT(ArHeld, ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_i))
  `KD_ASSERT(AwHeld, aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(aw_i))
  `KD_ASSERT(WHeld, w_valid_i && !w_ready_o |=> w_valid_i && $stable(w_i))
  `KD_ASSERT(ArTwoBeats, ar_valid_i |-> ar_i.len == 8'd1 && ar_i.size == AXI_SIZE_BEAT)
  `KD_ASSERT(AwOneOrTwoBeats, aw_valid_i |-> aw_i.len <= 8'd1 && aw_i.size == AXI_SIZE_BEAT)
  `KD_ASSERT(WStrobeNotZero, w_valid_i |-> w_i.strb != '0)
  `KD_ASSERT(BReadyHigh, $past(rst_ni) |-> b_ready_i)

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------

  typedef struct {
    int unsigned id;
    line_addr_t  line;
    longint      due;
    int unsigned beat;
    line_data_t  data;
    logic [1:0]  resp[2];
  } read_job_t;

  read_job_t   reads   [$];
  logic        read_ids[int unsigned];
  int unsigned r_id_q;

  function automatic int find_read(int unsigned id);
    foreach (reads[i]) if (reads[i].id == id) return i;
    return -1;
  endfunction

  function automatic void accept_read(kd_axi_ar_t ar);
    read_job_t  job;
    line_addr_t line;
    line = line_of_addr(ar.addr);
    if (ar.addr[OFFSET_W-1:0] != '0) fail($sformatf("AR address %h not line aligned", ar.addr));
    if (ar.len != 8'd1 || ar.size != AXI_SIZE_BEAT || ar.burst != AXI_BURST_INCR) begin
      fail($sformatf("AR len %0d size %0d burst %0d", ar.len, ar.size, ar.burst));
    end
    if (ar.cache != CacheAttr || ar.lock || ar.prot != '0 || ar.qos != '0) begin
      fail("AR attributes");
    end
    if (SLICES > 1 && slice_of(line) != slice_id_i) begin
      fail($sformatf("AR of line %h, whose home is another slice", line));
    end
    if (read_ids.exists(int'(ar.id))) fail($sformatf("AR id %0d reused while in flight", ar.id));
    if (port.write_pending(line)) begin
      fail($sformatf("AR of line %h while its write waits for B", line));
    end
    read_ids[int'(ar.id)] = 1'b1;
    job.id                = int'(ar.id);
    job.line              = line;
    job.due               = model.cycle + longint'($urandom_range(rd_lat_max, rd_lat_min));
    job.beat              = 0;
    job.data              = model.memory_line(line);
    job.resp[0]           = error_resp(rresp_err_pct);
    job.resp[1]           = error_resp(rresp_err_pct);
    if (job.resp[0] != AXI_RESP_OKAY || job.resp[1] != AXI_RESP_OKAY) begin
      port.rresp_injected++;
      port.rresp_lines[line] = 1'b1;
    end
    reads.push_back(job);
    if (traced(line)) $display("%0d AR id %0d data %h", model.cycle, ar.id, job.data);
    port.ar_total++;
    port.ar_count[line]  = port.reads_of(line) + 1;
    port.last_ar[line]   = model.cycle;
    port.read_busy[line] = port.read_pending(line) ? port.read_busy[line] + 1 : 1;
    port.reads_out++;
    if (port.reads_out > port.max_reads_out) port.max_reads_out = port.reads_out;
  endfunction

  function automatic logic read_due(read_job_t job);
    if (port.hold_active && job.line == port.hold_line && !port.hold_release) return 1'b0;
    return job.due <= model.cycle;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_ready_o <= 1'b0;
      r_valid_o  <= 1'b0;
      r_o        <= '0;
      reads.delete();
      read_ids.delete();
      if (port != null) begin
        port.read_busy.delete();
        port.reads_out = 0;
      end
    end else begin
      if (ar_valid_i && ar_ready_o) accept_read(ar_i);
      ar_ready_o <= chance(ar_ready_pct);

      // Finish the presented beat, then pick any due beat
      if (!(r_valid_o && !r_ready_i)) begin
        int unsigned due[$];
        due.delete();
        if (r_valid_o) begin
          int index;
          index = find_read(r_id_q);
          if (reads[index].beat == 1) begin
            line_addr_t line;
            line = reads[index].line;
            port.read_busy[line]--;
            port.last_r_done[line] = model.cycle;
            port.reads_out--;
            read_ids.delete(reads[index].id);
            reads.delete(index);
          end else begin
            reads[index].beat = 1;
          end
        end
        r_valid_o <= 1'b0;
        foreach (reads[i]) if (read_due(reads[i])) due.push_back(i);

        // Without interleaving, a started burst finishes first
        if (!chance(interleave_pct)) begin
          foreach (reads[i]) begin
            if (reads[i].beat == 1) begin
              due.delete();
              due.push_back(i);
              break;
            end
          end
        end
        if (due.size() != 0 && chance(r_valid_pct)) begin
          int unsigned pick;
          pick = due[$urandom_range(due.size()-1)];
          if (reads[pick].beat == 0) begin
            foreach (reads[i]) if (reads[i].beat == 1) port.interleaved++;
          end
          r_id_q    <= reads[pick].id;
          r_valid_o <= 1'b1;
          r_o.id    <= AXI_RID_W'(reads[pick].id);
          r_o.data  <= reads[pick].data[reads[pick].beat*AXI_DATA_W+:AXI_DATA_W];
          r_o.resp  <= reads[pick].resp[reads[pick].beat];
          r_o.last  <= reads[pick].beat == 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------

  typedef struct {
    kd_axi_aw_t  aw;
    line_addr_t  line;
    int unsigned beats;
    longint      accepted;
  } write_job_t;

  typedef struct {
    int unsigned id;
    line_addr_t  line;
    longint      due;
    logic [1:0]  resp;
  } resp_job_t;

  write_job_t  writes   [$];
  kd_axi_w_t   beats    [$];
  longint      beat_at  [$];
  resp_job_t   resps    [$];
  logic        write_ids[int unsigned];
  int unsigned b_id_q;

  function automatic void accept_write(kd_axi_aw_t aw);
    write_job_t job;
    line_addr_t line;
    line = line_of_addr(aw.addr);
    if (aw.addr[4:0] != '0) fail($sformatf("AW address %h not beat aligned", aw.addr));
    if (aw.len > 8'd1 || (aw.len == 8'd1 && aw.addr[5])) begin
      fail($sformatf("AW len %0d at %h leaves the line", aw.len, aw.addr));
    end
    if (aw.size != AXI_SIZE_BEAT || aw.burst != AXI_BURST_INCR) fail("AW size or burst");
    if (aw.cache != CacheAttr || aw.lock || aw.prot != '0 || aw.qos != '0) begin
      fail("AW attributes");
    end
    if (SLICES > 1 && slice_of(line) != slice_id_i) begin
      fail($sformatf("AW of line %h, whose home is another slice", line));
    end
    if (write_ids.exists(int'(aw.id))) fail($sformatf("AW id %0d reused while in flight", aw.id));
    if (port.write_pending(line)) begin
      fail($sformatf("second write of line %h before the first has its B", line));
    end
    write_ids[int'(aw.id)] = 1'b1;
    port.write_busy[line]  = port.write_pending(line) ? port.write_busy[line] + 1 : 1;
    port.last_aw[line]     = model.cycle;
    port.aw_count[line]    = port.writes_of(line) + 1;
    port.writes_out++;
    if (port.writes_out > port.max_writes_out) port.max_writes_out = port.writes_out;
    if (aw.len == 8'd1) port.two_beat++;
    else if (aw.addr[5]) port.one_beat_upper++;
    else port.one_beat_lower++;
    if (traced(line))
      $display("%0d AW id %0d addr %h len %0d", model.cycle, aw.id, aw.addr, aw.len);
    job.aw       = aw;
    job.line     = line;
    job.beats    = 0;
    job.accepted = model.cycle;
    writes.push_back(job);
  endfunction

  // W beats follow their AW transfers in order, and may arrive before them
  function automatic void match_beats();
    while (writes.size() != 0 && beats.size() != 0) begin
      kd_axi_w_t   beat;
      longint      arrived;
      int unsigned half;
      beat    = beats.pop_front();
      arrived = beat_at.pop_front();
      half    = int'(writes[0].aw.addr[5]) + writes[0].beats;

      // A write is under way from its first W beat, which may come before AW
      if (writes[0].beats == 0 && arrived < writes[0].accepted && port.last_ar.exists(
              writes[0].line
          ) && port.last_ar[writes[0].line] >= arrived) begin
        fail($sformatf(
             "AR of line %h at %0d while its write had sent W at %0d",
             writes[0].line,
             port.last_ar[writes[0].line],
             arrived
             ));
      end
      if (beat.last != (writes[0].beats == int'(writes[0].aw.len))) begin
        fail($sformatf(
             "WLAST %0d on beat %0d of a %0d-beat write",
             beat.last,
             writes[0].beats,
             writes[0].aw.len + 1
             ));
      end
      if (beat.strb == '0) fail("W beat with no strobe");
      if (beat.strb != '1) port.partial_beats++;
      if (traced(writes[0].line)) begin
        $display("%0d W id %0d half %0d strb %h data %h", model.cycle, writes[0].aw.id, half,
                 beat.strb, beat.data);
      end
      model.memory_write(writes[0].line, half, beat.strb, beat.data);
      writes[0].beats++;
      if (writes[0].beats > int'(writes[0].aw.len)) begin
        resp_job_t job;
        job.id   = int'(writes[0].aw.id);
        job.line = writes[0].line;
        job.due  = model.cycle + longint'($urandom_range(port.b_lat_max, port.b_lat_min));
        job.resp = error_resp(bresp_err_pct);
        if (job.resp != AXI_RESP_OKAY) begin
          port.bresp_injected++;
          port.bresp_lines[job.line] = 1'b1;
        end
        resps.push_back(job);
        void'(writes.pop_front());
      end
    end
  endfunction

  function automatic int find_resp(int unsigned id);
    foreach (resps[i]) if (resps[i].id == id) return i;
    return -1;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_ready_o <= 1'b0;
      w_ready_o  <= 1'b0;
      b_valid_o  <= 1'b0;
      b_o        <= '0;
      writes.delete();
      beats.delete();
      beat_at.delete();
      resps.delete();
      write_ids.delete();
      if (port != null) begin
        port.write_busy.delete();
        port.writes_out = 0;
      end
    end else begin
      if (aw_valid_i && aw_ready_o) accept_write(aw_i);
      if (w_valid_i && w_ready_o) begin
        beats.push_back(w_i);
        beat_at.push_back(model.cycle);
      end
      match_beats();
      aw_ready_o <= !port.aw_block && chance(aw_ready_pct);
      w_ready_o  <= chance(w_ready_pct);

      if (!(b_valid_o && !b_ready_i)) begin
        int unsigned due[$];
        due.delete();
        if (b_valid_o) begin
          int index;
          index = find_resp(b_id_q);
          port.write_busy[resps[index].line]--;
          port.last_b[resps[index].line] = model.cycle;
          port.writes_out--;
          port.b_handshakes++;
          write_ids.delete(resps[index].id);
          resps.delete(index);
        end
        b_valid_o <= 1'b0;
        foreach (resps[i]) if (resps[i].due <= model.cycle) due.push_back(i);
        if (due.size() != 0 && chance(b_valid_pct)) begin
          int unsigned pick;
          pick = due[$urandom_range(due.size()-1)];
          b_id_q    <= resps[pick].id;
          b_valid_o <= 1'b1;
          b_o.id    <= AXI_WID_W'(resps[pick].id);
          b_o.resp  <= resps[pick].resp;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // State for the testbench
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (port != null) begin
      port.idle = reads.size() == 0 && writes.size() == 0 && beats.size() == 0 && resps.size() == 0;
    end
  end

endmodule
