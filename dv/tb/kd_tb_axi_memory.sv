// ============================================================================
// kd_tb_axi_memory.sv
// AXI4 slave memory with latency, reordering and write log
// ============================================================================

`include "kd_assert.svh"

module kd_tb_axi_memory
  import kd_pkg::*;
  import kd_ref_pkg::*;
  import kd_tb_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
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

  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned HALF_BIT = $clog2(BEAT_BYTES);

  // --------------------------------------------------------------------------
  // Transactions
  // --------------------------------------------------------------------------

  class kd_tb_write;
    kd_axi_aw_t        aw;
    line_addr_t        line;
    int unsigned       beats;
    line_data_t        data;
    byte_mask_t        strb;
    logic        [1:0] resp;
    int                due;
  endclass

  class kd_tb_read;
    logic        [AXI_RID_W-1:0] id;
    line_addr_t                  line;
    line_data_t                  data;
    logic        [          1:0] resp    [AXI_BEATS];
    int                          due;
    int unsigned                 beat;
    kd_tb_write                  overlaps[        $];
  endclass

  class kd_tb_beat;
    kd_axi_w_t w;
    int        cycle;
  endclass

  localparam int unsigned BeatBuffer = 16;
  localparam logic [3:0] AxiCache = 4'b0011;

  kd_tb_random random;
  kd_tb_random race;
  kd_tb_beat   beats      [$];
  kd_tb_read   reads      [$];
  kd_tb_write  writes     [$];
  kd_tb_read   read_sent;
  kd_tb_write  write_sent;

  function automatic string where();
    return $sformatf("port %0d", PORT);
  endfunction

  function automatic logic [1:0] error_resp(int unsigned percent);
    if (!random.chance(percent)) begin
      return AXI_RESP_OKAY;
    end
    return random.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
  endfunction

  function automatic void reset_state();
    reads.delete();
    writes.delete();
    beats.delete();
    read_sent  = null;
    write_sent = null;
  endfunction

  // --------------------------------------------------------------------------
  // Reads that meet a write of their line
  // --------------------------------------------------------------------------

  // A byte that a waiting write carries is returned old or new at random,
  // because the block must not use it. A fill that keeps such a byte shows up
  // as a stale or wrong load in the reference model.
  function automatic logic [AXI_DATA_W-1:0] beat_data(kd_tb_read read);
    line_data_t  data;
    byte_mask_t  taken;
    int unsigned first;
    data  = read.data;
    first = read.beat * BEAT_BYTES;
    foreach (read.overlaps[position]) begin
      taken = byte_mask_t'(race.next64()) & read.overlaps[position].strb;
      for (int unsigned index = first; index < first + BEAT_BYTES; index++) begin
        if (read.overlaps[position].strb[index]) begin
          env.race_bytes++;
        end
        if (taken[index]) begin
          data[index*8+:8] = read.overlaps[position].data[index*8+:8];
          env.race_new++;
        end
      end
    end
    return data[read.beat*AXI_DATA_W+:AXI_DATA_W];
  endfunction

  function automatic void add_overlap(kd_tb_read read, kd_tb_write write);
    if (read.overlaps.size() == 0) begin
      env.race_reads++;
    end
    read.overlaps.push_back(write);
  endfunction

  // --------------------------------------------------------------------------
  // Address channels
  // --------------------------------------------------------------------------

  function automatic void take_ar();
    kd_tb_read  read;
    line_addr_t line;
    line = line_addr_t'(ar_i.addr >> OFFSET_W);
    if (ar_i.len != 8'(AXI_BEATS - 1) || ar_i.size != AXI_SIZE_BEAT
        || ar_i.burst != AXI_BURST_INCR || ar_i.addr[OFFSET_W-1:0] != '0) begin
      env.fail($sformatf(
               "%s AR id %0d addr 0x%010h len %0d size %0d burst %0d is not a line read",
               where(),
               ar_i.id,
               ar_i.addr,
               ar_i.len,
               ar_i.size,
               ar_i.burst
               ));
    end
    if (ar_i.cache != AxiCache || ar_i.lock || ar_i.prot != '0 || ar_i.qos != '0
        || int'(ar_i.id) >= int'(L2_MSHRS)) begin
      env.fail($sformatf(
               "%s AR id %0d cache %b lock %0d prot %0d qos %0d",
               where(),
               ar_i.id,
               ar_i.cache,
               ar_i.lock,
               ar_i.prot,
               ar_i.qos
               ));
    end
    if (slice_of_line(line) != PORT) begin
      env.fail($sformatf(
               "%s AR addr 0x%010h belongs to slice %0d", where(), ar_i.addr, slice_of_line(line)));
    end
    foreach (reads[position]) begin
      if (reads[position].id == ar_i.id) begin
        env.fail($sformatf(
                 "%s AR id %0d reused while line 0x%09h is outstanding",
                 where(),
                 ar_i.id,
                 reads[position].line
                 ));
      end
    end

    // Memory is read at the address handshake, and waiting writes of the
    // line are mixed in beat by beat
    read      = new();
    read.id   = ar_i.id;
    read.line = line;
    read.data = env.memory.read(line);
    read.due  = env.cycle + int'(env.latency);
    read.beat = 0;
    foreach (writes[position]) begin
      if (writes[position].line == line) begin
        add_overlap(read, writes[position]);
      end
    end
    foreach (read.resp[beat]) begin
      read.resp[beat] = error_resp(env.read_error_percent);
    end

    // Draw first and then force a due error, so that later transfers keep
    // their draws
    if (env.read_error_due && env.read_error_percent != 0) begin
      if (read.resp[0] == AXI_RESP_OKAY && read.resp[AXI_BEATS-1] == AXI_RESP_OKAY) begin
        read.resp[0] = AXI_RESP_SLVERR;
      end
      env.read_error_due = 1'b0;
    end
    reads.push_back(read);
    env.read_bursts++;
  endfunction

  function automatic void take_aw();
    kd_tb_write write;
    line_addr_t line;
    line = line_addr_t'(aw_i.addr >> OFFSET_W);
    if (aw_i.len > 8'(AXI_BEATS - 1) || aw_i.size != AXI_SIZE_BEAT
        || aw_i.burst != AXI_BURST_INCR || aw_i.addr[HALF_BIT-1:0] != '0
        || (aw_i.len == 8'(AXI_BEATS - 1) && aw_i.addr[OFFSET_W-1:0] != '0)) begin
      env.fail($sformatf(
               "%s AW id %0d addr 0x%010h len %0d size %0d burst %0d is not a line write",
               where(),
               aw_i.id,
               aw_i.addr,
               aw_i.len,
               aw_i.size,
               aw_i.burst
               ));
    end
    if (aw_i.cache != AxiCache || aw_i.lock || aw_i.prot != '0 || aw_i.qos != '0
        || int'(aw_i.id) >= int'(WB_ENTRIES)) begin
      env.fail($sformatf(
               "%s AW id %0d cache %b lock %0d prot %0d qos %0d",
               where(),
               aw_i.id,
               aw_i.cache,
               aw_i.lock,
               aw_i.prot,
               aw_i.qos
               ));
    end
    if (slice_of_line(line) != PORT) begin
      env.fail($sformatf(
               "%s AW addr 0x%010h belongs to slice %0d", where(), aw_i.addr, slice_of_line(line)));
    end
    foreach (writes[position]) begin
      if (writes[position].aw.id == aw_i.id) begin
        env.fail($sformatf(
                 "%s AW id %0d reused while line 0x%09h is outstanding",
                 where(),
                 aw_i.id,
                 writes[position].line
                 ));
      end
      if (writes[position].line == line) begin
        env.fail($sformatf(
                 "%s AW line 0x%09h written while an earlier write is outstanding", where(), line));
      end
    end
    write       = new();
    write.aw    = aw_i;
    write.line  = line;
    write.beats = 0;
    write.data  = '0;
    write.strb  = '0;
    write.due   = NEVER;
    write.resp  = AXI_RESP_OKAY;
    // No random draw unless errors are on, so other tests keep their order
    if (env.write_error_lines.exists(line)) begin
      write.resp = AXI_RESP_SLVERR;
    end else if (env.write_error_percent != 0) begin
      write.resp = error_resp(env.write_error_percent);
      if (env.write_error_due) begin
        if (write.resp == AXI_RESP_OKAY) begin
          write.resp = AXI_RESP_SLVERR;
        end
        env.write_error_due = 1'b0;
      end
    end
    writes.push_back(write);
    foreach (reads[position]) begin
      if (reads[position].line == line) begin
        add_overlap(reads[position], write);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Write data
  // --------------------------------------------------------------------------

  function automatic void take_w();
    kd_tb_beat beat;
    if (w_i.strb == '0) begin
      env.fail($sformatf("%s W beat with no strobe", where()));
    end
    beat       = new();
    beat.w     = w_i;
    beat.cycle = env.cycle;
    beats.push_back(beat);
  endfunction

  // W beats follow the order of their AW transfers and may come before them
  function automatic void match_beats();
    kd_tb_write  write;
    kd_tb_beat   beat;
    int unsigned offset;
    line_data_t  data;
    byte_mask_t  strb;
    string       verdict;

    while (beats.size() != 0) begin
      write = null;
      foreach (writes[position]) begin
        if (writes[position].beats <= int'(writes[position].aw.len)) begin
          write = writes[position];
          break;
        end
      end
      if (write == null) begin
        return;
      end
      beat   = beats.pop_front();

      offset = int'(write.aw.addr[OFFSET_W-1:0]) + write.beats * BEAT_BYTES;
      if (beat.w.last != (write.beats == int'(write.aw.len))) begin
        env.fail($sformatf(
                 "%s W beat %0d of line 0x%09h has last %0d",
                 where(),
                 write.beats,
                 write.line,
                 beat.w.last
                 ));
      end

      data    = line_data_t'(beat.w.data) << (offset * 8);
      strb    = byte_mask_t'(beat.w.strb) << offset;
      verdict = env.model.axi_write(write.line, data, strb, beat.cycle);
      if (verdict != "") begin
        env.fail($sformatf("%s write of line 0x%09h: %s", where(), write.line, verdict));
      end
      for (int unsigned index = 0; index < LINE_BYTES; index++) begin
        if (strb[index]) begin
          write.data[index*8+:8] = data[index*8+:8];
        end
      end
      write.strb |= strb;
      env.log_bytes(write.line, data, strb);
      write.beats++;
      env.write_beats++;
      env.bytes_written += $countones(strb);
      env.lines_written[write.line] = 1;
      if (write.beats > int'(write.aw.len)) begin
        write.due = env.cycle + int'(env.latency + env.write_delay);
        if (write.aw.len == 0) begin
          env.single_beat_writes++;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  // Beats of different reads interleave in random order
  function automatic void offer_r();
    kd_tb_read                  ready_reads[$];
    kd_tb_read                  chosen;
    logic      [AXI_DATA_W-1:0] data;
    foreach (reads[position]) begin
      if (reads[position].due <= env.cycle + 1 && !env.hold_reads.exists(
              reads[position].line
          ) && !(reads[position].beat != 0 && env.hold_second_beats.exists(
              reads[position].line
          ))) begin
        ready_reads.push_back(reads[position]);
      end
    end
    r_valid_o <= 1'b0;
    read_sent = null;
    if (ready_reads.size() == 0) begin
      return;
    end
    chosen    = ready_reads[random.below(ready_reads.size())];
    read_sent = chosen;
    data      = beat_data(chosen);
    r_valid_o <= 1'b1;
    r_o.id    <= chosen.id;
    // An error beat carries wrong data, so a line kept from it shows up
    r_o.data  <= (chosen.resp[chosen.beat] == AXI_RESP_OKAY) ? data : ~data;
    r_o.resp  <= chosen.resp[chosen.beat];
    r_o.last  <= (chosen.beat == AXI_BEATS - 1);
  endfunction

  function automatic void finish_r();
    read_sent.beat++;
    if (read_sent.beat == AXI_BEATS) begin
      foreach (reads[position]) begin
        if (reads[position] == read_sent) begin
          reads.delete(position);
          break;
        end
      end
    end
    if (env.measuring) begin
      env.window_read_beats[PORT]++;
    end
  endfunction

  function automatic void offer_b();
    b_valid_o <= 1'b0;
    write_sent = null;
    foreach (writes[position]) begin
      if (writes[position].due <= env.cycle + 1 && !env.hold_writes.exists(
              writes[position].line
          )) begin
        write_sent = writes[position];
        b_valid_o <= 1'b1;
        b_o.id    <= write_sent.aw.id;
        b_o.resp  <= write_sent.resp;
        break;
      end
    end
  endfunction

  // A write reaches memory with an OKAY response and is dropped otherwise
  function automatic void finish_b();
    kd_tb_write_error_t failure;
    if (write_sent.resp == AXI_RESP_OKAY) begin
      env.memory.write(write_sent.line, write_sent.data, write_sent.strb);
    end else begin
      env.model.write_lost(write_sent.line, write_sent.strb, env.cycle);
      failure.cycle = env.cycle;
      failure.slice = PORT;
      failure.line  = write_sent.line;
      failure.strb  = write_sent.strb;
      env.write_errors.push_back(failure);
    end
    foreach (writes[position]) begin
      if (writes[position] == write_sent) begin
        writes.delete(position);
        break;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle behaviour
  // --------------------------------------------------------------------------

  always @(posedge clk_i or negedge rst_ni) begin
    if (random == null) begin
      random = new(env.seed, 1000 + PORT);
      race   = new(env.seed, 1100 + PORT);
    end
    if (!rst_ni) begin
      reset_state();
      r_valid_o  <= 1'b0;
      b_valid_o  <= 1'b0;
      ar_ready_o <= 1'b0;
      aw_ready_o <= 1'b0;
      w_ready_o  <= 1'b0;
    end else begin
      if (r_valid_o && r_ready_i) begin
        finish_r();
      end
      if (b_valid_o && b_ready_i) begin
        finish_b();
      end
      if (ar_valid_i && ar_ready_o) begin
        take_ar();
      end
      if (aw_valid_i && aw_ready_o) begin
        take_aw();
      end
      if (w_valid_i && w_ready_o) begin
        take_w();
      end
      match_beats();

      if (!(r_valid_o && !r_ready_i)) begin
        offer_r();
      end
      if (env.measuring) begin
        env.window_reads_open[PORT] += reads.size();
      end
      if (!(b_valid_o && !b_ready_i)) begin
        offer_b();
      end

      ar_ready_o <= random.chance(env.ready_percent) && !env.hold_ar[PORT];
      aw_ready_o <= random.chance(env.ready_percent);
      w_ready_o  <= random.chance(env.ready_percent) && beats.size() < BeatBuffer - 1;
    end
  end

  // --------------------------------------------------------------------------
  // Protocol rules
  // --------------------------------------------------------------------------

  logic ar_line_burst;
  logic aw_line_burst;

  assign ar_line_burst = ar_i.len == 8'(AXI_BEATS - 1) && ar_i.size == AXI_SIZE_BEAT
      && ar_i.burst == AXI_BURST_INCR;
  assign aw_line_burst = aw_i.len < 8'(AXI_BEATS) && aw_i.size == AXI_SIZE_BEAT
      && aw_i.burst == AXI_BURST_INCR;

  `KD_ASSERT(ArLineBurst, ar_valid_i |-> ar_line_burst)
  `KD_ASSERT(AwLineBurst, aw_valid_i |-> aw_line_burst)
  `KD_ASSERT(WStrobeSet, w_valid_i |-> w_i.strb != '0)
  `KD_ASSERT(ArHeld, ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_i))
  `KD_ASSERT(AwHeld, aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(aw_i))
  `KD_ASSERT(WHeld, w_valid_i && !w_ready_o |=> w_valid_i && $stable(w_i))
  `KD_ASSERT(BAlwaysTaken, b_valid_o |-> b_ready_i)

endmodule
