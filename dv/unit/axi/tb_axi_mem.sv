// ============================================================================
// tb_axi_mem.sv
// Behavioral AXI4 memory with random timing and errors
// ============================================================================

module tb_axi_mem
  import kd_pkg::*;
  import tb_axi_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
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

  localparam int unsigned HalfBytes = AXI_STRB_W;
  localparam logic [3:0] ExpectedCache = 4'b0011;
  localparam logic [1:0] RespExOkay = 2'b01;

  // ----------------------------------------------------------------------------
  // Records for the testbench
  // ----------------------------------------------------------------------------

  read_rec_t   read_log          [$];
  write_rec_t  write_log         [$];
  resp_rec_t   resp_log          [$];
  int unsigned errors;

  // Knobs
  int unsigned ready_pct;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned err_pct;

  // Coverage of the timing the master must survive
  int unsigned interleaved_beats;
  int unsigned r_stalls;
  int unsigned w_before_aw;
  int unsigned one_beat_upper;
  int unsigned one_beat_lower;
  int unsigned two_beat_writes;

  initial begin
    errors            = 0;
    interleaved_beats = 0;
    r_stalls          = 0;
    w_before_aw       = 0;
    one_beat_upper    = 0;
    one_beat_lower    = 0;
    two_beat_writes   = 0;
    if (!$value$plusargs("mem_ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("mem_lat_min=%d", lat_min)) lat_min = 2;
    if (!$value$plusargs("mem_lat_max=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("mem_err_pct=%d", err_pct)) err_pct = 5;
  end

  function automatic void fail(string message);
    errors++;
    $display("%t MEM ERROR: %s", $time, message);
  endfunction

  function automatic logic chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // ----------------------------------------------------------------------------
  // Storage
  // ----------------------------------------------------------------------------

  line_data_t mem[line_addr_t];

  function automatic line_data_t read_line(line_addr_t line);
    return mem.exists(line) ? mem[line] : initial_line(line);
  endfunction

  function automatic void write_line(line_addr_t line, byte_mask_t mask, line_data_t data);
    mem[line] = merge_bytes(read_line(line), mask, data);
  endfunction

  // ----------------------------------------------------------------------------
  // Master-side handshake rules
  // ----------------------------------------------------------------------------

  // Flops start unknown, so the quiet check waits for one edge in reset
  int unsigned reset_edges;
  initial reset_edges = 0;

  logic       ar_wait_q;
  logic       aw_wait_q;
  logic       w_wait_q;
  kd_axi_ar_t ar_prev_q;
  kd_axi_aw_t aw_prev_q;
  kd_axi_w_t  w_prev_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      if (reset_edges > 0 && (ar_valid_i || aw_valid_i || w_valid_i))
        fail("valid asserted in reset");
      reset_edges++;
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
      w_wait_q  <= 1'b0;
    end else begin
      if (ar_wait_q && (!ar_valid_i || ar_i != ar_prev_q)) fail("AR dropped or changed");
      if (aw_wait_q && (!aw_valid_i || aw_i != aw_prev_q)) fail("AW dropped or changed");
      if (w_wait_q && (!w_valid_i || w_i != w_prev_q)) fail("W dropped or changed");
      ar_wait_q <= ar_valid_i && !ar_ready_o;
      aw_wait_q <= aw_valid_i && !aw_ready_o;
      w_wait_q  <= w_valid_i && !w_ready_o;
      ar_prev_q <= ar_i;
      aw_prev_q <= aw_i;
      w_prev_q  <= w_i;
    end
  end

  // ----------------------------------------------------------------------------
  // Reads
  // ----------------------------------------------------------------------------

  typedef struct {
    int unsigned id;
    longint      due;
    int unsigned beat;
    line_data_t  data;
    logic [1:0]  resp[2];
  } read_job_t;

  read_job_t   reads    [$];
  longint      cycle;
  logic        r_busy_q;
  int unsigned r_job_q;
  logic        ids_busy [int unsigned];

  // EXOKAY counts as an error because the block never asks for exclusive access
  function automatic logic [1:0] pick_resp();
    if (!chance(err_pct)) return AXI_RESP_OKAY;
    case ($urandom_range(
        2
    ))
      0:       return AXI_RESP_SLVERR;
      1:       return AXI_RESP_DECERR;
      default: return RespExOkay;
    endcase
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle      <= 0;
      ar_ready_o <= 1'b0;
      r_valid_o  <= 1'b0;
      r_busy_q   <= 1'b0;
      r_o        <= '0;
    end else begin
      cycle <= cycle + 1;

      // Address
      if (ar_valid_i && ar_ready_o) begin
        read_job_t job;
        read_rec_t rec;
        if (ar_i.addr[OFFSET_W-1:0] != '0)
          fail($sformatf("AR address %h not line aligned", ar_i.addr));
        if (ar_i.len != 8'd1 || ar_i.size != AXI_SIZE_BEAT || ar_i.burst != AXI_BURST_INCR)
          fail("AR burst is not 2 x 32 bytes INCR");
        if (ar_i.cache != ExpectedCache || ar_i.lock || ar_i.prot != '0 || ar_i.qos != '0)
          fail("AR attributes wrong");
        if (ids_busy.exists(int'(ar_i.id))) fail($sformatf("AR id %0d already in flight", ar_i.id));
        ids_busy[int'(ar_i.id)] = 1'b1;
        job.id                  = int'(ar_i.id);
        job.due                 = cycle + longint'($urandom_range(lat_max, lat_min));
        job.beat                = 0;
        job.data                = read_line(ar_i.addr[PADDR_W-1:OFFSET_W]);
        job.resp[0]             = pick_resp();
        job.resp[1]             = pick_resp();
        reads.push_back(job);
        rec.id   = job.id;
        rec.line = ar_i.addr[PADDR_W-1:OFFSET_W];
        rec.data = job.data;
        rec.err  = (job.resp[0] != AXI_RESP_OKAY) || (job.resp[1] != AXI_RESP_OKAY);
        read_log.push_back(rec);
      end
      ar_ready_o <= chance(ready_pct);

      // Data, one beat at a time from a random due read
      if (r_valid_o && !r_ready_i) begin
        r_stalls++;
      end else begin
        automatic int unsigned due[$];
        if (r_valid_o) begin
          if (reads[r_job_q].beat == 1) begin
            ids_busy.delete(reads[r_job_q].id);
            reads.delete(r_job_q);
          end else begin
            reads[r_job_q].beat = 1;
          end
        end
        r_valid_o <= 1'b0;
        for (int unsigned i = 0; i < reads.size(); i++) begin
          if (reads[i].due <= cycle) due.push_back(i);
        end
        if (due.size() != 0 && chance(ready_pct)) begin
          int unsigned pick;
          pick = due[$urandom_range(due.size()-1)];
          r_job_q   <= pick;
          r_valid_o <= 1'b1;
          r_o.id    <= AXI_RID_W'(reads[pick].id);
          r_o.data  <= reads[pick].data[reads[pick].beat*AXI_DATA_W+:AXI_DATA_W];
          r_o.resp  <= reads[pick].resp[reads[pick].beat];
          r_o.last  <= (reads[pick].beat == 1);
          if (reads[pick].beat == 0 && reads.find_first_index(job) with (job.beat == 1).size() != 0)
            interleaved_beats++;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Writes
  // ----------------------------------------------------------------------------

  typedef struct {
    int unsigned id;
    longint      due;
    logic [1:0]  resp;
  } resp_job_t;

  kd_axi_aw_t  aws       [          $];
  kd_axi_w_t   ws        [          $];
  resp_job_t   resps     [          $];
  logic        lines_busy[line_addr_t];
  line_addr_t  resp_line [int unsigned];
  logic        b_busy_q;
  int unsigned b_job_q;

  // Pair each address with its beats in order and apply the write
  function automatic void complete_writes();
    while (aws.size() != 0 && ws.size() >= int'(aws[0].len) + 1) begin
      kd_axi_aw_t  aw;
      write_rec_t  rec;
      int unsigned base;
      resp_job_t   job;
      aw       = aws.pop_front();
      rec.id   = int'(aw.id);
      rec.line = aw.addr[PADDR_W-1:OFFSET_W];
      rec.mask = '0;
      rec.data = '0;
      if (aw.addr[4:0] != '0) fail($sformatf("AW address %h not beat aligned", aw.addr));
      if (aw.len > 8'd1 || (aw.len == 8'd1 && aw.addr[5]))
        fail($sformatf("AW burst len %0d at %h leaves the line", aw.len, aw.addr));
      if (aw.size != AXI_SIZE_BEAT || aw.burst != AXI_BURST_INCR) fail("AW size or burst wrong");
      if (aw.cache != ExpectedCache || aw.lock || aw.prot != '0 || aw.qos != '0)
        fail("AW attributes wrong");
      if (aw.len == 8'd1) two_beat_writes++;
      else if (aw.addr[5]) one_beat_upper++;
      else one_beat_lower++;
      base = aw.addr[5] ? HalfBytes : 0;
      for (int unsigned beat = 0; beat <= aw.len; beat++) begin
        kd_axi_w_t w;
        w = ws.pop_front();
        if (w.last != (beat == int'(aw.len))) fail("WLAST on the wrong beat");
        if (w.strb == '0) fail("W beat with no strobe");
        for (int unsigned b = 0; b < HalfBytes; b++) begin
          rec.mask[base+b]        = w.strb[b];
          rec.data[(base+b)*8+:8] = w.data[b*8+:8];
        end
        base += HalfBytes;
      end
      if (lines_busy.exists(rec.line)) fail($sformatf("second write to line %h on AXI", rec.line));
      lines_busy[rec.line] = 1'b1;
      if (resp_line.exists(rec.id)) fail($sformatf("AW id %0d already in flight", rec.id));
      resp_line[rec.id] = rec.line;
      write_line(rec.line, rec.mask, rec.data);
      write_log.push_back(rec);
      job.id   = rec.id;
      job.due  = cycle + longint'($urandom_range(lat_max, lat_min));
      job.resp = pick_resp();
      resps.push_back(job);
    end
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_ready_o <= 1'b0;
      w_ready_o  <= 1'b0;
      b_valid_o  <= 1'b0;
      b_busy_q   <= 1'b0;
      b_o        <= '0;
    end else begin
      if (aw_valid_i && aw_ready_o) aws.push_back(aw_i);
      if (w_valid_i && w_ready_o) begin
        int unsigned claimed;
        claimed = 0;
        foreach (aws[i]) claimed += int'(aws[i].len) + 1;
        if (ws.size() >= claimed) w_before_aw++;
        ws.push_back(w_i);
      end
      complete_writes();
      aw_ready_o <= chance(ready_pct);
      w_ready_o  <= chance(ready_pct);

      // Responses in random order once due
      if (!(b_valid_o && !b_ready_i)) begin
        automatic int unsigned due[$];
        if (b_valid_o) begin
          resp_rec_t rec;
          rec.id  = resps[b_job_q].id;
          rec.err = (resps[b_job_q].resp != AXI_RESP_OKAY);
          resp_log.push_back(rec);
          lines_busy.delete(resp_line[rec.id]);
          resp_line.delete(rec.id);
          resps.delete(b_job_q);
        end
        b_valid_o <= 1'b0;
        for (int unsigned i = 0; i < resps.size(); i++) begin
          if (resps[i].due <= cycle) due.push_back(i);
        end
        if (due.size() != 0 && chance(ready_pct)) begin
          int unsigned pick;
          pick = due[$urandom_range(due.size()-1)];
          b_job_q   <= pick;
          b_valid_o <= 1'b1;
          b_o.id    <= AXI_WID_W'(resps[pick].id);
          b_o.resp  <= resps[pick].resp;
        end
      end
    end
  end

  function automatic logic idle();
    return reads.size() == 0 && resps.size() == 0 && aws.size() == 0 && ws.size() == 0
        && !r_valid_o && !b_valid_o;
  endfunction

endmodule
