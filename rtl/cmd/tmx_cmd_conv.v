// Convolution arithmetic of the descriptor slot. We form the products one
// after the other on one sequential multiplier: OW*OH, then times batch (the
// GEMM M), Cp*R, then times S (K), IH*a_row_stride, and after the extension
// record IH*sa_stride. A pixel count past MDIM_W bits fails the descriptor
// before its record is read.
module tmx_cmd_conv #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    start,
    record_done,
    record_needed,
    draining,
    drain_start,
    out_width,
    out_height,
    batch,
    channels,
    kernel_rows,
    kernel_cols,
    in_height,
    a_stride,
    sa_stride,
    busy,
    step_done,
    set_rows,
    set_depth,
    product,
    overflow,
    image_done,
    scale_image_done,
    record_start
);

  `include "tmx_defs.vh"

  localparam integer PROD_W = 48;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire record_done;
  input wire record_needed;
  input wire draining;
  input wire drain_start;
  input wire [DIM_W-1:0] out_width;
  input wire [DIM_W-1:0] out_height;
  input wire [BATCH_W-1:0] batch;
  input wire [DIM_W-1:0] channels;
  input wire [GEO_W-1:0] kernel_rows;
  input wire [GEO_W-1:0] kernel_cols;
  input wire [DIM_W-1:0] in_height;
  input wire [31:0] a_stride;
  input wire [31:0] sa_stride;

  output wire busy;
  output wire step_done;
  output wire set_rows;
  output wire set_depth;
  output wire [AXI_AW-1:0] product;
  output wire overflow;
  output wire image_done;
  output wire scale_image_done;
  output wire record_start;

  localparam [2:0] CS_PIX = 3'd0;
  localparam [2:0] CS_M = 3'd1;
  localparam [2:0] CS_KR = 3'd2;
  localparam [2:0] CS_K = 3'd3;
  localparam [2:0] CS_IMG = 3'd4;
  localparam [2:0] CS_SIMG = 3'd5;
  localparam [2:0] CS_LOAD = 3'd7;  // the descriptor fields reach the job slot

  reg phase_reg;
  reg [2:0] step_reg;

  wire mul_busy;
  wire [PROD_W-1:0] mul_product;

  // Step control
  wire live = phase_reg && !draining && !drain_start;
  wire done_now = live && !mul_busy;
  wire too_many = mul_product[PROD_W-1:MDIM_W] != {(PROD_W - MDIM_W) {1'b0}};
  wire fail = done_now && (step_reg == CS_M) && too_many;
  wire img_done = done_now && (step_reg == CS_IMG);
  wire simg_done = done_now && (step_reg == CS_SIMG);
  wire next = record_done || (done_now && !fail && (step_reg != CS_IMG) && (step_reg != CS_SIMG));
  wire [2:0] step_next = record_done ? CS_SIMG : step_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
      step_reg  <= CS_PIX;
    end else begin
      if (start) begin
        phase_reg <= 1'b1;
        step_reg  <= CS_LOAD;
      end else if (next) begin
        phase_reg <= 1'b1;
        step_reg  <= step_next;
      end else if (fail || img_done || simg_done || draining) begin
        phase_reg <= 1'b0;
      end
    end
  end

  // Cp = 32 * ceil(C_in / 32), up to 2^16
  wire [DIM_W:0] cin_sum = {1'b0, channels} + {{(DIM_W - 4) {1'b0}}, 5'd31};
  wire [DIM_W:0] cp_elems = {cin_sum[DIM_W:5], 5'b00000};

  // Operands of the next product
  reg [AXI_AW-1:0] mul_a;
  reg [DIM_W-1:0] mul_b;

  always @(*) begin
    case (step_next)
      CS_PIX: begin
        mul_a = {{(AXI_AW - DIM_W) {1'b0}}, out_width};
        mul_b = out_height;
      end
      CS_M: begin
        mul_a = mul_product[AXI_AW-1:0];
        mul_b = {{(DIM_W - BATCH_W) {1'b0}}, batch};
      end
      CS_KR: begin
        mul_a = {{(AXI_AW - DIM_W - 1) {1'b0}}, cp_elems};
        mul_b = {{(DIM_W - GEO_W) {1'b0}}, kernel_rows};
      end
      CS_K: begin
        mul_a = mul_product[AXI_AW-1:0];
        mul_b = {{(DIM_W - GEO_W) {1'b0}}, kernel_cols};
      end
      CS_IMG: begin
        mul_a = {{(AXI_AW - 32) {1'b0}}, a_stride};
        mul_b = in_height;
      end
      default: begin
        mul_a = {{(AXI_AW - 32) {1'b0}}, sa_stride};
        mul_b = in_height;
      end
    endcase
  end

  tmx_cmd_mul #(
      .A_W(AXI_AW),
      .B_W(DIM_W),
      .P_W(PROD_W)
  ) u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (next),
      .multiplicand(mul_a),
      .multiplier  (mul_b),
      .busy        (mul_busy),
      .product     (mul_product)
  );

  wire unused_bits = ^{mul_product[PROD_W-1:AXI_AW], cin_sum[4:0]};

  assign busy             = phase_reg;
  assign step_done        = done_now;
  assign set_rows         = done_now && (step_reg == CS_M);
  assign set_depth        = done_now && (step_reg == CS_K);
  assign product          = mul_product[AXI_AW-1:0];
  assign overflow         = fail;
  assign image_done       = img_done;
  assign scale_image_done = simg_done;
  assign record_start     = img_done && record_needed;

endmodule
