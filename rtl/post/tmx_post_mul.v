// Unsigned multiplier in three stages: four partial products of 16-bit
// pieces, then the low and high halves of their sum side by side, then the
// carry from the low half into the high half.
module tmx_post_mul #(
    parameter integer A_W = 32,
    parameter integer B_W = 32
) (
    input wire clk,
    input wire load_partial,
    input wire load_reduce,
    input wire load_sum,
    input wire [A_W-1:0] s_a,
    input wire [B_W-1:0] s_b,
    output wire [A_W+B_W-1:0] product
);

  localparam integer LO_W = 16;
  localparam integer A_HI_W = A_W - LO_W;
  localparam integer B_HI_W = B_W - LO_W;
  localparam integer P_W = A_W + B_W;
  localparam integer HIGH_W = P_W - 2 * LO_W;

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

  // Low 32 bits with their carries, and the high part without them
  wire [2*LO_W+1:0] low_sum = {2'b00, low_low_reg} + {2'b00, low_high_reg[LO_W-1:0], {LO_W{1'b0}}} +
      {2'b00, high_low_reg[LO_W-1:0], {LO_W{1'b0}}};
  wire [HIGH_W-1:0] high_sum = high_high_reg + {{(HIGH_W - B_HI_W) {1'b0}}, low_high_reg[LO_W+B_HI_W-1:LO_W]} +
      {{(HIGH_W - A_HI_W) {1'b0}}, high_low_reg[A_HI_W+LO_W-1:LO_W]};

  reg [2*LO_W+1:0] low_reg;
  reg [HIGH_W-1:0] high_reg;

  always @(posedge clk) begin
    if (load_reduce) begin
      low_reg  <= low_sum;
      high_reg <= high_sum;
    end
  end

  // Carry
  reg [P_W-1:0] product_reg;

  always @(posedge clk) begin
    if (load_sum) begin
      product_reg <= {
        high_reg + {{(HIGH_W - 2) {1'b0}}, low_reg[2*LO_W+1:2*LO_W]}, low_reg[2*LO_W-1:0]
      };
    end
  end

  assign product = product_reg;

endmodule
