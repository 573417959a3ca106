// Unsigned multiplier in two stages: four partial products of 16-bit pieces,
// then their sum.
module tmx_post_mul #(
    parameter integer A_W = 32,
    parameter integer B_W = 32
) (
    input wire clk,
    input wire load_partial,
    input wire load_sum,
    input wire [A_W-1:0] s_a,
    input wire [B_W-1:0] s_b,
    output wire [A_W+B_W-1:0] product
);

  localparam integer LO_W = 16;
  localparam integer A_HI_W = A_W - LO_W;
  localparam integer B_HI_W = B_W - LO_W;
  localparam integer P_W = A_W + B_W;

  wire [LO_W-1:0] a_low = s_a[LO_W-1:0];
  wire [A_HI_W-1:0] a_high = s_a[A_W-1:LO_W];
  wire [LO_W-1:0] b_low = s_b[LO_W-1:0];
  wire [B_HI_W-1:0] b_high = s_b[B_W-1:LO_W];

  // Partial products
  reg [2*LO_W-1:0] low_low_reg;
  reg [LO_W+B_HI_W-1:0] low_high_reg;
  reg [A_HI_W+LO_W-1:0] high_low_reg;
  reg [A_HI_W+B_HI_W-1:0] high_high_reg;

  always @(posedge clk) begin
    if (load_partial) begin
      low_low_reg   <= a_low * b_low;
      low_high_reg  <= {{B_HI_W{1'b0}}, a_low} * {{LO_W{1'b0}}, b_high};
      high_low_reg  <= {{LO_W{1'b0}}, a_high} * {{A_HI_W{1'b0}}, b_low};
      high_high_reg <= a_high * b_high;
    end
  end

  // Sum
  wire [P_W-1:0] middle = {{(P_W - LO_W - B_HI_W) {1'b0}}, low_high_reg} +
      {{(P_W - A_HI_W - LO_W) {1'b0}}, high_low_reg};
  wire [P_W-1:0] sum = {{(P_W - 2 * LO_W) {1'b0}}, low_low_reg} + (middle << LO_W) +
      ({{(P_W - A_HI_W - B_HI_W) {1'b0}}, high_high_reg} << (2 * LO_W));

  reg [P_W-1:0] product_reg;

  always @(posedge clk) begin
    if (load_sum) begin
      product_reg <= sum;
    end
  end

  assign product = product_reg;

endmodule
