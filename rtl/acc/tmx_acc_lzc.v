// Leading-zero count as a balanced tree. The input is padded below with a
// one, so an all-zero input counts WIDTH.
module tmx_acc_lzc #(
    parameter integer WIDTH   = 38,
    parameter integer COUNT_W = 6
) (
    input  wire [  WIDTH-1:0] value,
    output wire [COUNT_W-1:0] count
);

  localparam integer LEVELS = $clog2(WIDTH + 1);
  localparam integer SIZE = 1 << LEVELS;

  wire [SIZE-1:0] padded = {value, 1'b1, {(SIZE - WIDTH - 1) {1'b0}}};

  genvar level, group;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer GROUPS = SIZE >> level;
      localparam integer CW = (level > 0) ? level : 1;
      wire [GROUPS-1:0] zero;
      wire [GROUPS*CW-1:0] lead;
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        if (level == 0) begin : g_bit
          assign zero[group] = !padded[group];
          assign lead[group] = 1'b0;
        end else begin : g_merge
          wire high_zero = g_level[level-1].zero[2*group+1];
          wire low_zero = g_level[level-1].zero[2*group];
          if (level == 1) begin : g_first
            assign lead[group] = high_zero;
          end else begin : g_next
            wire [CW-2:0] high_lead = g_level[level-1].lead[(2*group+1)*(CW-1)+:CW-1];
            wire [CW-2:0] low_lead = g_level[level-1].lead[(2*group)*(CW-1)+:CW-1];
            assign lead[group*CW+:CW] = high_zero ? {1'b1, low_lead} : {1'b0, high_lead};
          end
          assign zero[group] = high_zero && low_zero;
        end
      end
    end
  endgenerate

  wire [LEVELS-1:0] total = g_level[LEVELS].lead;
  wire unused_ends = ^{g_level[0].lead, g_level[LEVELS].zero};

  generate
    if (COUNT_W > LEVELS) begin : g_wide
      assign count = {{(COUNT_W - LEVELS) {1'b0}}, total};
    end else begin : g_narrow
      assign count = total[COUNT_W-1:0];
    end
  endgenerate

endmodule
