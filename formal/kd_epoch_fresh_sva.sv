// ============================================================================
// kd_epoch_fresh_sva.sv
// Fresh full S lines hold data read since the last acquire
// ============================================================================

`include "kd_assert.svh"

module kd_epoch_fresh_sva
  import kd_pkg::*;
  import kd_l2_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Tag write port of kd_l2tag and the fill it carries
  input logic     tag_we_i,
  input l2_set_t  tag_waddr_i,
  input tag_row_t tag_wdata_i,
  input logic     fill_write_i,
  input l2_way_t  fill_way_i,
  input logic     fill_new_i,

  input logic   clear_current_i,
  input epoch_t epoch_i
);

  // --------------------------------------------------------------------------
  // Ghost freshness
  // --------------------------------------------------------------------------

  // As in kd_epoch_fv: a way is new when a fill installed it from a read
  // whose current bit was still set at the tag write, and no acquire came
  // since. A way rewritten with another tag is not new.
  logic     [L2_WAYS-1:0] new_q   [L2_SETS];
  tag_row_t               shadow_q[L2_SETS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        new_q[set]    <= '0;
        shadow_q[set] <= '0;
      end
    end else begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        if (tag_we_i && tag_waddr_i == l2_set_t'(set)) begin
          shadow_q[set] <= tag_wdata_i;
          for (int unsigned way = 0; way < L2_WAYS; way++) begin
            if (fill_write_i && fill_way_i == l2_way_t'(way)) begin
              new_q[set][way] <= fill_new_i && !clear_current_i;
            end else begin
              new_q[set][way] <= new_q[set][way] && !clear_current_i && tag_wdata_i[way].valid
                  && tag_wdata_i[way].tag == shadow_q[set][way].tag;
            end
          end
        end else if (clear_current_i) begin
          new_q[set] <= '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Property
  // --------------------------------------------------------------------------

  logic fresh_is_new;

  always_comb begin
    fresh_is_new = 1'b1;
    for (int unsigned set = 0; set < L2_SETS; set++) begin
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        if (shadow_q[set][way].valid && shadow_q[set][way].sys && shadow_q[set][way].full
            && shadow_q[set][way].epoch == epoch_i && !new_q[set][way]) begin
          fresh_is_new = 1'b0;
        end
      end
    end
  end

  `KD_PROVE(FreshIsNew_A, fresh_is_new)

endmodule
