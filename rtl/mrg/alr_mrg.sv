// Placeholder with the final ports; the body lands with the unit
`include "alr_assert.svh"

module alr_mrg (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    input  alr_pkg::frame_cfg_t       cfg_i
);



endmodule
