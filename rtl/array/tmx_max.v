// Maximum of ROWS unsigned values through a balanced tree of comparators.
// ROWS is a power of two.
module tmx_max #(
    parameter integer ROWS  = 32,
    parameter integer WIDTH = 11
) (
    input  wire [ROWS*WIDTH-1:0] s_values,
    output wire [     WIDTH-1:0] m_max
);

  localparam integer LEVELS = $clog2(ROWS);

  genvar level, pair;
  generate
    if (LEVELS == 0) begin : g_pass
      assign m_max = s_values;
    end else begin : g_tree
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer OUTS = ROWS >> (level + 1);
        wire [2*OUTS*WIDTH-1:0] in_values;
        wire [  OUTS*WIDTH-1:0] out_values;

        if (level == 0) begin : g_first
          assign in_values = s_values;
        end else begin : g_next
          assign in_values = g_level[level-1].out_values;
        end

        for (pair = 0; pair < OUTS; pair = pair + 1) begin : g_pair
          wire [WIDTH-1:0] low = in_values[WIDTH*(2*pair)+:WIDTH];
          wire [WIDTH-1:0] high = in_values[WIDTH*(2*pair+1)+:WIDTH];

          assign out_values[WIDTH*pair+:WIDTH] = (high > low) ? high : low;
        end
      end

      assign m_max = g_level[LEVELS-1].out_values;
    end
  endgenerate

endmodule
