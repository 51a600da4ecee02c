// ============================================================================
// tb_kd_addr_map.sv
// Address map round trip and spread checks
// ============================================================================

module tb_kd_addr_map;
  import kd_pkg::*;

  localparam int unsigned Lines = 200_000;
  localparam int unsigned TagW = LINE_ADDR_W - SLICE_BITS - L2_SET_W;

  int unsigned errors = 0;
  int unsigned checked = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR: %s", message);
  endfunction

  // --------------------------------------------------------------------------
  // Reference map, bit by bit
  // --------------------------------------------------------------------------

  function automatic int unsigned model_slice(line_addr_t line);
    int unsigned slice;
    slice = 0;
    for (int unsigned bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      if (SLICE_BITS > 0 && line[bit_index]) slice ^= 1 << (bit_index % SLICE_BITS);
    end
    return slice;
  endfunction

  function automatic int unsigned model_set(line_addr_t line);
    int unsigned set;
    set = 0;
    for (int unsigned bit_index = 0; bit_index < L2_SET_W; bit_index++) begin
      if (line[SLICE_BITS+bit_index]) set ^= 1 << bit_index;
    end
    for (int unsigned bit_index = 0; bit_index < TagW; bit_index++) begin
      if (line[SLICE_BITS+L2_SET_W+bit_index]) set ^= 1 << (bit_index % L2_SET_W);
    end
    return set;
  endfunction

  function automatic line_addr_t random_line();
    return line_addr_t'({$urandom(), $urandom()});
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  task automatic check_line(line_addr_t line);
    line_addr_t rebuilt;
    rebuilt = line_of(slice_of(line), set_of(line), tag_of(line));
    checked++;
    if (rebuilt != line) fail($sformatf("line %h rebuilt as %h", line, rebuilt));
    if (int'(slice_of(line)) != model_slice(line))
      fail($sformatf("line %h slice %0d, expected %0d", line, slice_of(line), model_slice(line)));
    if (int'(set_of(line)) != model_set(line))
      fail($sformatf("line %h set %0d, expected %0d", line, set_of(line), model_set(line)));
    if (line_addr_t'(tag_of(line)) != (line >> (SLICE_BITS + L2_SET_W)))
      fail($sformatf("line %h tag %h", line, tag_of(line)));
  endtask

  // Every slice, set and tag names exactly one line
  task automatic check_fields(int unsigned slice, int unsigned set, l2_tag_t tag);
    line_addr_t line;
    line = line_of(slice_id_t'(slice), l2_set_t'(set), tag);
    if (int'(slice_of(line)) != slice || int'(set_of(line)) != set || tag_of(line) != tag)
      fail($sformatf("slice %0d set %0d tag %h gave line %h", slice, set, tag, line));
  endtask

  // Streams a large power of two apart must not meet in one set of one slice
  task automatic check_aligned_streams(int unsigned shift);
    int unsigned seen [int unsigned];
    line_addr_t  line;
    int unsigned key;
    for (int unsigned stream = 0; stream < 8; stream++) begin
      line = (line_addr_t'(1) << (LINE_ADDR_W - 2)) + (line_addr_t'(stream) << shift);
      key  = slice_of(line) * L2_SETS + set_of(line);
      if (seen.exists(key))
        fail($sformatf(
             "streams %0d and %0d apart at bit %0d share slice %0d set %0d",
             seen[key],
             stream,
             shift,
             slice_of(
                 line
             ),
             set_of(
                 line
             )
             ));
      seen[key] = stream;
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    for (int unsigned count = 0; count < Lines; count++) check_line(random_line());
    for (int unsigned bit_index = 0; bit_index < LINE_ADDR_W; bit_index++) begin
      check_line(line_addr_t'(1) << bit_index);
      check_line(~(line_addr_t'(1) << bit_index));
    end

    for (int unsigned slice = 0; slice < SLICES; slice++) begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        check_fields(slice, set, '0);
        check_fields(slice, set, '1);
        check_fields(slice, set, l2_tag_t'({$urandom(), $urandom()}));
      end
    end

    // Eight streams spread only when there are enough slices and sets for them
    if (SLICES * L2_SETS >= 64) begin
      for (int unsigned shift = SLICE_BITS + L2_SET_W; shift < LINE_ADDR_W - 5; shift++) begin
        check_aligned_streams(shift);
      end
    end

    $display("%s build: %0d lines checked", CFG_NAME, checked);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
