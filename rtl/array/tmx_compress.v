// Carry-save reduction of ROWS_IN rows to ROWS_OUT rows through levels of 4:2
// compressors. Rows are summed modulo 2^WIDTH, so signed rows must arrive
// sign-extended to WIDTH. ROWS_IN and ROWS_OUT are powers of two, ROWS_OUT >= 2.
module tmx_compress #(
    parameter integer ROWS_IN  = 32,
    parameter integer ROWS_OUT = 8,
    parameter integer WIDTH    = 24
) (
    input  wire [ ROWS_IN*WIDTH-1:0] s_rows,
    output wire [ROWS_OUT*WIDTH-1:0] m_rows
);

  localparam integer LEVELS = $clog2(ROWS_IN / ROWS_OUT);

  function [WIDTH-2:0] major;
    input [WIDTH-2:0] x;
    input [WIDTH-2:0] y;
    input [WIDTH-2:0] z;
    begin
      major = (x & y) | (x & z) | (y & z);
    end
  endfunction

  genvar level, quad;
  generate
    if (LEVELS == 0) begin : g_pass
      assign m_rows = s_rows;
    end else begin : g_tree
      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        localparam integer ROWS = ROWS_IN >> (level + 1);
        wire [2*ROWS*WIDTH-1:0] in_rows;
        wire [  ROWS*WIDTH-1:0] out_rows;

        if (level == 0) begin : g_first
          assign in_rows = s_rows;
        end else begin : g_next
          assign in_rows = g_level[level-1].out_rows;
        end

        // 4:2 compressors from two 3:2 rows. The carry out of the top bit
        // is dropped, which is exact modulo 2^WIDTH.
        for (quad = 0; quad < ROWS / 2; quad = quad + 1) begin : g_quad
          wire [WIDTH-1:0] row0 = in_rows[WIDTH*(4*quad)+:WIDTH];
          wire [WIDTH-1:0] row1 = in_rows[WIDTH*(4*quad+1)+:WIDTH];
          wire [WIDTH-1:0] row2 = in_rows[WIDTH*(4*quad+2)+:WIDTH];
          wire [WIDTH-1:0] row3 = in_rows[WIDTH*(4*quad+3)+:WIDTH];
          wire [WIDTH-1:0] sum1 = row0 ^ row1 ^ row2;
          wire [WIDTH-1:0] carry1 = {
            major(row0[WIDTH-2:0], row1[WIDTH-2:0], row2[WIDTH-2:0]), 1'b0
          };
          wire [WIDTH-1:0] sum2 = sum1 ^ carry1 ^ row3;

          assign out_rows[WIDTH*(2*quad)+:WIDTH] = sum2;
          assign out_rows[WIDTH*(2*quad+1)+:WIDTH] = {
            major(sum1[WIDTH-2:0], carry1[WIDTH-2:0], row3[WIDTH-2:0]), 1'b0
          };
        end
      end

      assign m_rows = g_level[LEVELS-1].out_rows;
    end
  endgenerate

endmodule
