// Two-line scratchpad writes never share a bank
module tmx_spw_pair_sva #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    flush,
    sleep,
    s_step_valid,
    s_step_half,
    s_step_aload,
    s_pre_valid,
    s_pre_half,
    s_spw_valid,
    s_spw_ready,
    s_spw_half,
    s_spw_row,
    s_spw_slice
);

  `include "tmx_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic flush;
  input logic sleep;
  input logic s_step_valid;
  input logic s_step_half;
  input logic s_step_aload;
  input logic s_pre_valid;
  input logic s_pre_half;
  input logic [3:0] s_spw_valid;
  input logic [3:0] s_spw_ready;
  input logic [3:0] s_spw_half;
  input logic [4*BLK_W-1:0] s_spw_row;
  input logic [4*SLICE_W-1:0] s_spw_slice;

  // Bank within the operand group, from the placement rule
  integer bank[0:3];
  always_comb begin
    for (int port = 0; port < 4; port++)
    bank[port] = (int'(s_spw_row[port*BLK_W+:BLK_W]) + int'(s_spw_slice[port*SLICE_W+:SLICE_W])) % LANES;
  end

  // A sparse pre-read of the lower A line also takes the A banks of its half
  function automatic logic group_read(input logic half, input logic operand_b);
    group_read = (s_step_valid && (s_step_half == half) && (operand_b || s_step_aload)) ||
        (!operand_b && s_pre_valid && (s_pre_half == half));
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // Ports 0 and 1 carry A lines, ports 2 and 3 carry B lines. The DMA sends
  // two lines that would meet in one bank as two single lines, so the upper
  // port of a pair waits only for a compute read of its group.
  genvar pair;
  generate
    for (pair = 0; pair < 2; pair = pair + 1) begin : g_pair
      localparam integer LOW = 2 * pair;
      localparam integer HIGH = 2 * pair + 1;

      a_pair_banks :
      assert property (s_spw_valid[LOW] && s_spw_valid[HIGH] && (s_spw_half[LOW] == s_spw_half[HIGH]) |->
                       bank[LOW] != bank[HIGH])
      else $error("tmx_spm: lines of one pair in bank %0d of the same group", bank[LOW]);

      a_pair_wait :
      assert property (s_spw_valid[HIGH] && !s_spw_ready[HIGH] |-> sleep || group_read(
          s_spw_half[HIGH], pair == 1
      ))
      else $error("tmx_spm: port %0d held with no compute read of its banks", HIGH);

      c_pair_same_half :
      cover property (s_spw_valid[LOW] && s_spw_valid[HIGH] && (s_spw_half[LOW] == s_spw_half[HIGH]));
    end
  endgenerate

endmodule

bind tmx_spm tmx_spw_pair_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_spw_pair_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .sleep       (sleep),
    .s_step_valid(s_step_valid),
    .s_step_half (s_step_half),
    .s_step_aload(s_step_aload),
    .s_pre_valid (s_pre_valid),
    .s_pre_half  (s_pre_half),
    .s_spw_valid (s_spw_valid),
    .s_spw_ready (s_spw_ready),
    .s_spw_half  (s_spw_half),
    .s_spw_row   (s_spw_row),
    .s_spw_slice (s_spw_slice)
);
