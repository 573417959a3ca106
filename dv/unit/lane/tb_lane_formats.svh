// Operand format helpers for the lane testbench: element extraction and the
// zero and special classes that the zero-group rule needs

function automatic bit is_fp8(bit [FMT_W-1:0] fmt);
  return fmt == FMT_E4M3 || fmt == FMT_E5M2 || fmt == FMT_MXE4M3 || fmt == FMT_MXE5M2;
endfunction

function automatic bit is_e5m2(bit [FMT_W-1:0] fmt);
  return fmt == FMT_E5M2 || fmt == FMT_MXE5M2;
endfunction

function automatic bit fmt_is_fp4(bit [FMT_W-1:0] fmt);
  return fmt == FMT_FP4 || fmt == FMT_MXFP4;
endfunction

function automatic bit fmt_is_wide(bit [FMT_W-1:0] fmt);
  return fmt == FMT_FP16 || fmt == FMT_BF16;
endfunction

function automatic bit fmt_is_mx(bit [FMT_W-1:0] fmt);
  return fmt == FMT_MXE4M3 || fmt == FMT_MXE5M2 || fmt == FMT_MXFP4;
endfunction

function automatic int fmt_groups(bit [FMT_W-1:0] fmt);
  return fmt_is_fp4(fmt) ? 2 : 1;
endfunction

// Elements of group g of a 32-byte line: 32 bytes, nibbles 32g to 32g+31
// (FP4), or the eight 16-bit elements of slice half khalf
function automatic void group_elements(input bit [7:0] line[32], input bit [FMT_W-1:0] fmt,
                                       input bit khalf, input int g, output bit [15:0] e[]);
  if (fmt_is_fp4(fmt)) begin
    e = new[32];
    for (int k = 0; k < 32; k++) begin
      bit [7:0] byte_value = line[(32*g+k)/2];
      e[k] = {12'd0, (k % 2 == 0) ? byte_value[3:0] : byte_value[7:4]};
    end
  end else if (fmt_is_wide(fmt)) begin
    e = new[8];
    for (int k = 0; k < 8; k++) e[k] = {line[16*khalf+2*k+1], line[16*khalf+2*k]};
  end else begin
    e = new[32];
    for (int k = 0; k < 32; k++) e[k] = {8'd0, line[k]};
  end
endfunction

// Zero of either sign, and infinity or NaN, by format
function automatic bit elem_zero(bit [FMT_W-1:0] fmt, bit [15:0] v);
  if (fmt == FMT_INT8) return v[7:0] == 8'h00;
  if (fmt_is_fp4(fmt)) return v[2:0] == 3'd0;
  if (fmt_is_wide(fmt)) return v[14:0] == 15'd0;
  return v[6:0] == 7'd0;
endfunction

function automatic bit elem_special(bit [FMT_W-1:0] fmt, bit [15:0] v);
  if (fmt == FMT_FP16) return v[14:10] == 5'h1F;
  if (fmt == FMT_BF16) return v[14:7] == 8'hFF;
  if (is_e5m2(fmt)) return v[6:2] == 5'h1F;
  if (is_fp8(fmt)) return v[6:0] == 7'h7F;
  return 1'b0;
endfunction

function automatic bit all_zero(bit [FMT_W-1:0] fmt, bit [15:0] e[]);
  foreach (e[k]) if (!elem_zero(fmt, e[k])) return 1'b0;
  return 1'b1;
endfunction

function automatic bit any_special(bit [FMT_W-1:0] fmt, bit [15:0] e[]);
  foreach (e[k]) if (elem_special(fmt, e[k])) return 1'b1;
  return 1'b0;
endfunction
