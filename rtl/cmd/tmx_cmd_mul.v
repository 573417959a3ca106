// Sequential shift-add multiplier, one multiplier bit per cycle
module tmx_cmd_mul #(
    parameter integer A_W = 40,
    parameter integer B_W = 16,
    parameter integer P_W = 48
) (
    clk,
    rst_n,
    start,
    multiplicand,
    multiplier,
    busy,
    product
);

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [A_W-1:0] multiplicand;
  input wire [B_W-1:0] multiplier;
  output wire busy;
  output wire [P_W-1:0] product;

  reg [P_W-1:0] acc_reg;
  reg [P_W-1:0] shifted_reg;
  reg [B_W-1:0] bits_reg;

  // The loop ends when no multiplier bit is left
  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {P_W{1'b0}};
      shifted_reg <= {P_W{1'b0}};
      bits_reg <= {B_W{1'b0}};
    end else if (start) begin
      acc_reg <= {P_W{1'b0}};
      shifted_reg <= {{(P_W - A_W) {1'b0}}, multiplicand};
      bits_reg <= multiplier;
    end else if (bits_reg != {B_W{1'b0}}) begin
      if (bits_reg[0]) begin
        acc_reg <= acc_reg + shifted_reg;
      end
      shifted_reg <= {shifted_reg[P_W-2:0], 1'b0};
      bits_reg <= {1'b0, bits_reg[B_W-1:1]};
    end
  end

  assign busy = bits_reg != {B_W{1'b0}};
  assign product = acc_reg;

endmodule
