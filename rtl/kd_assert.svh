// ============================================================================
// kd_assert.svh
// Assertion, assumption and cover macros
// ============================================================================

`ifndef KD_ASSERT_SVH
`define KD_ASSERT_SVH

// ----------------------------------------------------------------------------
// Concurrent properties on clk_i, disabled in reset
// ----------------------------------------------------------------------------

// Simulation-only: synthesis and the formal front end never see these, because
// the formal front end accepts one-expression properties only (see KD_PROVE).
`ifndef SYNTHESIS
`ifndef FORMAL
`define KD_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define KD_ASSERT_CLK(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");
`define KD_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define KD_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`endif
`endif

`ifndef KD_ASSERT
`define KD_ASSERT(name, prop)
`define KD_ASSERT_CLK(name, prop, clk, rst_n)
`define KD_ASSUME(name, prop)
`define KD_COVER(name, prop)
`endif

// ----------------------------------------------------------------------------
// Provable properties of one boolean expression
// ----------------------------------------------------------------------------

// The same expression is checked as concurrent SVA in simulation and as an
// immediate assertion under the formal front end.
`ifdef FORMAL
`define KD_PROVE(name, expr) \
  always_ff @(posedge clk_i) begin \
    if (rst_ni) begin \
      name: assert (expr); \
    end \
  end
`define KD_PROVE_ASSUME(name, expr) \
  always_ff @(posedge clk_i) begin \
    if (rst_ni) begin \
      name: assume (expr); \
    end \
  end
`elsif SYNTHESIS
`define KD_PROVE(name, expr)
`define KD_PROVE_ASSUME(name, expr)
`else
`define KD_PROVE(name, expr) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s", `"name`");
`define KD_PROVE_ASSUME(name, expr) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (expr));
`endif

`endif
