// Clock gate wrapper: latch-based integrated clock gate. Maps to the ASAP7
// ICG cell in synthesis; the latch is transparent while clk is low.
module tmx_cg (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg en_latch;

  always @(*) begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end

  assign gclk = clk & en_latch;

endmodule
