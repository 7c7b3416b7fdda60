// Reset synchronizer: asynchronous assert, synchronous release
module alr_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The stages are reset asynchronously and drive the block's reset tree by design
  /* verilator lint_off SYNCASYNCNET */
  logic [Stages-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */
  logic [Stages-1:0] sync_d;

  if (Stages > 1) begin : gen_chain
    assign sync_d = {sync_q[Stages-2:0], 1'b1};
  end else begin : gen_single
    assign sync_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= sync_d;
    end
  end

  assign rst_no = sync_q[Stages-1];

endmodule
