// Clock gate wrapper. Synthesis maps it to the ASAP7 integrated clock gate;
// the simulation model is the usual latch, transparent while clk is low.
module tmx_cg (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

`ifdef TMX_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  reg en_latch;

  always @(*) begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end

  assign gclk = clk & en_latch;
`endif

endmodule
