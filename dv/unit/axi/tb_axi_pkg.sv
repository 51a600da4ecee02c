// ============================================================================
// tb_axi_pkg.sv
// Records and memory image shared by the AXI testbenches
// ============================================================================

package tb_axi_pkg;
  import kd_pkg::*;

  // One record per read at its AR handshake, with the data that will return
  typedef struct {
    int unsigned id;
    line_addr_t  line;
    line_data_t  data;
    logic        err;
  } read_rec_t;

  // One record per write once its address and every data beat have arrived
  typedef struct {
    int unsigned id;
    line_addr_t  line;
    byte_mask_t  mask;
    line_data_t  data;
  } write_rec_t;

  // One record per B handshake
  typedef struct {
    int unsigned id;
    logic        err;
  } resp_rec_t;

  // Untouched memory reads as a hash of the address
  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t value;
    for (int unsigned word = 0; word < LINE_W / 32; word++) begin
      value[word*32+:32] = 32'(line) * 32'h9e37_79b1 ^ (word * 32'h0101_0101) ^ 32'h5a5a_0000;
    end
    return value;
  endfunction

  function automatic line_data_t merge_bytes(line_data_t old_line, byte_mask_t mask,
                                             line_data_t new_line);
    line_data_t value;
    value = old_line;
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      if (mask[b]) value[b*8+:8] = new_line[b*8+:8];
    end
    return value;
  endfunction

endpackage
