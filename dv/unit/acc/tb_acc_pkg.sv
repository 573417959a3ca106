// Blocks, expected items and the reference arithmetic of the accumulator
// Testbench arithmetic mixes int with bus widths on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// testbench
package tb_acc_pkg;

  // Activation codes of the specification
  localparam int REF_ACT_RELU = 1;
  localparam int REF_ACT_CLAMP = 2;

  // One output block as tmx_seq would run it
  class block_t;
    int index;
    int rows;
    int cols;
    int slices;
    int chunk_slices;
    bit par;
    int init;
    int fmt_d;
    int act;
    bit two;
    byte clamp_lo;
    byte clamp_hi;
    int unsigned bias[];
    int unsigned mult[];
    int shift[];
    int bubble_pct;
    bit in_range;

    function new(int index, int blk);
      this.index = index;
      par = index[0];
      bias = new[blk];
      mult = new[blk];
      shift = new[blk];
    endfunction

    function int sub_rows(int lanes);
      return (rows + lanes - 1) / lanes;
    endfunction

    function int sub_cols(int lanes);
      return (cols + lanes - 1) / lanes;
    endfunction

    function int chunks();
      return (slices + chunk_slices - 1) / chunk_slices;
    endfunction

    // Random parameters with the edges that requantization cares about. In-range
    // blocks keep results inside the INT8 range so that ties and the
    // activation bounds decide the output.
    function void fill_params();
      foreach (bias[c]) begin
        if (in_range) begin
          bias[c]  = $urandom_range(0, 64) - 32;
          mult[c]  = ($urandom_range(0, 3) == 0) ? -$urandom_range(1, 3) : $urandom_range(1, 3);
          shift[c] = $urandom_range(0, 3);
          continue;
        end
        bias[c] = $urandom();
        case ($urandom_range(
            0, 9
        ))
          0: mult[c] = 1;
          1: mult[c] = 32'h7fff_ffff;
          2: mult[c] = 32'h8000_0000;
          3: mult[c] = 32'hffff_ffff;
          4, 5: mult[c] = $urandom_range(0, 65535);
          default: mult[c] = $urandom();
        endcase
        case ($urandom_range(
            0, 9
        ))
          0: shift[c] = 0;
          1: shift[c] = 63;
          2: shift[c] = $urandom_range(1, 8);
          default: shift[c] = $urandom_range(20, 45);
        endcase
      end
    endfunction
  endclass

  // Random group sum, mostly full range so that wrap-around is exercised
  function automatic int unsigned random_sum(bit in_range);
    if (in_range) return $urandom_range(0, 40) - 20;
    case ($urandom_range(
        0, 19
    ))
      0: return 0;
      1: return 32'h7fff_ffff;
      2: return 32'h8000_0000;
      3, 4, 5, 6, 7: return $urandom_range(0, 1 << 20) - (1 << 19);
      default: return $urandom();
    endcase
  endfunction

  // INT8 requantization: p = acc * mult, round half to even after the
  // shift, activation, then saturation
  function automatic byte requant(int acc, int mult, int shift, int act, byte lo, byte hi);
    longint p = longint'(acc) * longint'(mult);
    longint q;
    longint unsigned rem;
    longint unsigned half;
    longint y;
    if (shift == 0) begin
      y = p;
    end else begin
      q = p >>> shift;
      rem = p - (q <<< shift);
      half = 64'd1 << (shift - 1);
      if (rem > half || (rem == half && q[0])) q = q + 1;
      y = q;
    end
    if (act == REF_ACT_RELU && y < 0) y = 0;
    if (act == REF_ACT_CLAMP) begin
      if (y < longint'(lo)) y = lo;
      if (y > longint'(hi)) y = hi;
    end
    if (y > 127) y = 127;
    if (y < -128) y = -128;
    return byte'(y);
  endfunction

  // One drain segment
  class seg_item;
    int col;
    int count;
    bit rowend;
    bit blkend;
    bit par;
    int unsigned data[$];
  endclass

  // One output beat
  class beat_item;
    int bytes;
    bit last;
    byte unsigned data[$];
  endclass

endpackage
