// Synchronizer for one asynchronous level

module sw_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic async_i,
    output logic sync_o
);

  logic [Stages-1:0] chain;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chain <= '0;
    end else begin
      chain <= {chain[Stages-2:0], async_i};
    end
  end

  assign sync_o = chain[Stages-1];

endmodule
