// One accumulator lane. It picks the start value of an update (stored value,
// bypassed write, zero or bias), adds the step's group sums on two adders in
// series and hands the result to the write stage eight cycles after the read.
// Each adder owns three stages so that the rounding FP adders can take their
// place later. In INT32 the sum is formed in the first stage and carried.
module tmx_acc_lane (
    input wire clk,

    input wire [8:1] load,
    input wire [5:1] load_two,
    input wire       add_two,

    input wire [1:0] start,
    input wire [31:0] bias,
    input wire [31:0] rdata,
    input wire bypass_load,

    input wire [31:0] s_gs0,
    input wire [31:0] s_gs1,

    output wire [31:0] wr_value
);

  localparam [1:0] START_BYPASS = 2'd1;
  localparam [1:0] START_ZERO = 2'd2;
  localparam [1:0] START_BIAS = 2'd3;

  reg [31:0] gs0_1_reg;
  reg [31:0] gs0_2_reg;
  reg [31:0] gs1_reg[1:5];
  reg [31:0] start_2_reg;
  reg [31:0] bypass_reg;
  reg [31:0] sum_reg[3:8];

  reg [31:0] start_value;
  integer s;

  always @(*) begin
    case (start)
      START_BYPASS: start_value = bypass_reg;
      START_ZERO: start_value = 32'd0;
      START_BIAS: start_value = bias;
      default: start_value = rdata;
    endcase
  end

  // Group sums in
  always @(posedge clk) begin
    if (load[1]) begin
      gs0_1_reg <= s_gs0;
    end
    if (load[2]) begin
      gs0_2_reg   <= gs0_1_reg;
      start_2_reg <= start_value;
    end
  end

  // Second group, only on two-group steps
  always @(posedge clk) begin
    if (load_two[1]) begin
      gs1_reg[1] <= s_gs1;
    end
    for (s = 2; s <= 5; s = s + 1) begin
      if (load_two[s]) begin
        gs1_reg[s] <= gs1_reg[s-1];
      end
    end
  end

  // Bypass of the value written while the entry is read
  always @(posedge clk) begin
    if (bypass_load) begin
      bypass_reg <= sum_reg[8];
    end
  end

  // First adder
  always @(posedge clk) begin
    if (load[3]) begin
      sum_reg[3] <= start_2_reg + gs0_2_reg;
    end
    if (load[4]) begin
      sum_reg[4] <= sum_reg[3];
    end
    if (load[5]) begin
      sum_reg[5] <= sum_reg[4];
    end
  end

  // Second adder, held still on one-group steps
  always @(posedge clk) begin
    if (load[6]) begin
      sum_reg[6] <= add_two ? sum_reg[5] + gs1_reg[5] : sum_reg[5];
    end
    if (load[7]) begin
      sum_reg[7] <= sum_reg[6];
    end
    if (load[8]) begin
      sum_reg[8] <= sum_reg[7];
    end
  end

  assign wr_value = sum_reg[8];

endmodule
