// Operand scratchpad. Each half holds one A tile and one B tile in LANES
// single-port banks per operand, with line l of row r in bank (r + l) mod LANES,
// so the LANES lines of a step come from LANES different banks and are rotated
// back into lane order on the way out. Write ports 0 and 1 reach only the A
// banks and ports 2 and 3 only the B banks, and a write to a bank that compute
// reads waits on its port. Beside the banks sit the MX scale store, one RAM per
// half and operand, read with the lines on MX steps only, and the 2:4 index
// store, one RAM per half, read on sparse steps only. A sparse A-load step
// needs two lines per row, so the lower one is read by a pre-read in the cycle
// before and held here until the step's own read of the upper one comes out.
module tmx_spm #(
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
    s_step_k,
    s_step_tag,
    m_line_valid,
    m_line_aload,
    m_line_a,
    m_line_b,
    m_line_tag,
    s_spw_valid,
    s_spw_ready,
    s_spw_half,
    s_spw_row,
    s_spw_slice,
    s_spw_data,
    s_ssw_valid,
    s_ssw_ready,
    s_ssw_half,
    s_ssw_op,
    s_ssw_grp,
    s_ssw_slice,
    s_ssw_data,
    m_scale_a,
    m_scale_b,
    s_pre_valid,
    s_pre_half,
    s_pre_ti,
    s_pre_line,
    m_line_a2,
    s_isw_valid,
    s_isw_ready,
    s_isw_half,
    s_isw_grp,
    s_isw_slice,
    s_isw_data,
    m_idx,
    stall_bank
);

  `include "tmx_defs.vh"

  localparam integer GROUPS = 4;
  localparam integer PORTS = 4;
  localparam integer ROW_HI_W = BLK_W - LANE_W;
  localparam integer ROTATE_STAGES = $clog2(LANES);
  localparam integer SCL_RAMS = 4;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire sleep;

  input wire s_step_valid;
  input wire s_step_half;
  input wire s_step_aload;
  input wire [SLICE_W-1:0] s_step_k;
  input wire [TAG_W-1:0] s_step_tag;

  output wire m_line_valid;
  output wire m_line_aload;
  output wire [LANES*LINE_W-1:0] m_line_a;
  output wire [LANES*LINE_W-1:0] m_line_b;
  output wire [TAG_W-1:0] m_line_tag;

  input wire [PORTS-1:0] s_spw_valid;
  output wire [PORTS-1:0] s_spw_ready;
  input wire [PORTS-1:0] s_spw_half;
  input wire [PORTS*BLK_W-1:0] s_spw_row;
  input wire [PORTS*SLICE_W-1:0] s_spw_slice;
  input wire [PORTS*LINE_W-1:0] s_spw_data;

  input wire s_ssw_valid;
  output wire s_ssw_ready;
  input wire s_ssw_half;
  input wire s_ssw_op;
  input wire [SUB_W-1:0] s_ssw_grp;
  input wire [SLICE_W-1:0] s_ssw_slice;
  input wire [SCL_LINE_W-1:0] s_ssw_data;
  output wire [SCL_LINE_W-1:0] m_scale_a;
  output wire [SCL_LINE_W-1:0] m_scale_b;

  input wire s_pre_valid;
  input wire s_pre_half;
  input wire [SUB_W-1:0] s_pre_ti;
  input wire [SLICE_W-1:0] s_pre_line;
  output wire [LANES*LINE_W-1:0] m_line_a2;

  input wire s_isw_valid;
  output wire s_isw_ready;
  input wire s_isw_half;
  input wire [SUB_W-1:0] s_isw_grp;
  input wire [SSLICE_W-1:0] s_isw_slice;
  input wire [IDX_LINE_W-1:0] s_isw_data;
  output wire [IDX_LINE_W-1:0] m_idx;

  output wire stall_bank;

  genvar g;
  genvar p;
  genvar i;
  genvar s;

  // Compute reads, whole bank groups. A sparse step's k field is its sparse
  // slice ks: B reads value line ks, and an A-load step reads A line 2ks + 1
  // after the pre-read has fetched line 2ks.
  wire [SUB_W-1:0] step_ti = s_step_tag[T_TI+:SUB_W];
  wire [SUB_W-1:0] step_tj = s_step_tag[T_TJ+:SUB_W];
  wire step_sparse = s_step_tag[T_SPARSE];
  wire [SLICE_W-1:0] step_line_a = step_sparse ? {s_step_k[SLICE_W-2:0], 1'b1} : s_step_k;
  wire [SPM_AW-1:0] addr_a = {step_ti, step_line_a};
  wire [SPM_AW-1:0] addr_b = {step_tj, s_step_k};
  wire [SPM_AW-1:0] addr_pre = {s_pre_ti, s_pre_line};

  wire [GROUPS-1:0] step_read;
  assign step_read[0] = s_step_valid && !s_step_half && s_step_aload;
  assign step_read[1] = s_step_valid && !s_step_half;
  assign step_read[2] = s_step_valid && s_step_half && s_step_aload;
  assign step_read[3] = s_step_valid && s_step_half;

  // The pre-read blocks DMA writes to its A banks like any compute read
  wire [GROUPS-1:0] group_read;
  assign group_read[0] = step_read[0] || (s_pre_valid && !s_pre_half);
  assign group_read[1] = step_read[1];
  assign group_read[2] = step_read[2] || (s_pre_valid && s_pre_half);
  assign group_read[3] = step_read[3];

  // Write ports
  wire [PORTS*SPM_BANK_W-1:0] write_bank;
  wire [PORTS*SPM_AW-1:0] write_addr;
  wire [PORTS-1:0] write_blocked;
  wire [PORTS-1:0] write_grant;

  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire [BLK_W-1:0] row = s_spw_row[p*BLK_W+:BLK_W];
      wire [SLICE_W-1:0] slice = s_spw_slice[p*SLICE_W+:SLICE_W];
      wire [1:0] group = {s_spw_half[p], p >= 2};

      if (LANES > 1) begin : g_rotated
        wire [ROW_HI_W-1:0] row_high = row[BLK_W-1:LANE_W];
        wire [  LANE_W-1:0] bank_local = row[LANE_W-1:0] + slice[LANE_W-1:0];

        assign write_bank[p*SPM_BANK_W+:SPM_BANK_W] = {group, bank_local};
        assign write_addr[p*SPM_AW+:SPM_AW] = {row_high, slice};
      end else begin : g_single
        // A single-lane build has one bank per group, which holds every row
        assign write_bank[p*SPM_BANK_W+:SPM_BANK_W] = group;
        assign write_addr[p*SPM_AW+:SPM_AW] = {row, slice};
      end
      assign write_blocked[p] = group_read[group];
    end
  endgenerate

  // Within each pair the lower port wins a bank both want
  wire same_bank_a = write_bank[0+:SPM_BANK_W] == write_bank[SPM_BANK_W+:SPM_BANK_W];
  wire same_bank_b = write_bank[2*SPM_BANK_W+:SPM_BANK_W] == write_bank[3*SPM_BANK_W+:SPM_BANK_W];

  // We also refuse writes while the banks sleep, so that a line that arrives
  // before the wake-up waits instead of being dropped by the macro.
  wire port_open = rst_n && !flush && !sleep;

  assign s_spw_ready[0] = port_open && !write_blocked[0];
  assign s_spw_ready[1] = port_open && !write_blocked[1] && !(s_spw_valid[0] && same_bank_a);
  assign s_spw_ready[2] = port_open && !write_blocked[2];
  assign s_spw_ready[3] = port_open && !write_blocked[3] && !(s_spw_valid[2] && same_bank_b);
  assign write_grant = s_spw_valid & s_spw_ready;

  // Banks
  wire [LINE_W-1:0] bank_rdata[0:SPM_BANKS-1];

  generate
    for (g = 0; g < SPM_BANKS; g = g + 1) begin : g_bank
      localparam [SPM_BANK_W-1:0] BANK = g;
      localparam integer GROUP = g / LANES;

      localparam integer FIRST = 2 * (GROUP % 2);
      localparam [0:0] HALF = (GROUP >= 2);

      // Only the pair of ports of this bank's operand can write it
      wire read = group_read[GROUP];
      wire pre_read = s_pre_valid && (s_pre_half == HALF);
      wire write0 = write_grant[FIRST] && (write_bank[FIRST*SPM_BANK_W+:SPM_BANK_W] == BANK);
      wire write1 = write_grant[FIRST+1] && (write_bank[(FIRST+1)*SPM_BANK_W+:SPM_BANK_W] == BANK);
      wire [SPM_AW-1:0] read_addr = (GROUP % 2 == 1) ? addr_b : pre_read ? addr_pre : addr_a;
      wire [SPM_AW-1:0] addr = read ? read_addr :
          write0 ? write_addr[FIRST*SPM_AW+:SPM_AW] : write_addr[(FIRST+1)*SPM_AW+:SPM_AW];
      wire [LINE_W-1:0] wdata = write0 ? s_spw_data[FIRST*LINE_W+:LINE_W] :
          s_spw_data[(FIRST+1)*LINE_W+:LINE_W];

      tmx_ram_1rw #(
          .DEPTH(SPM_LINES),
          .WIDTH(LINE_W)
      ) u_ram (
          .clk  (clk),
          .sleep(sleep),
          .en   (read || write0 || write1),
          .we   (!read),
          .addr (addr),
          .wdata(wdata),
          .rdata(bank_rdata[g])
      );
    end
  endgenerate

  // Output stage
  reg line_valid_reg;
  reg line_aload_reg;
  reg [TAG_W-1:0] line_tag_reg;
  reg half_a_reg;
  reg half_b_reg;
  reg [LANE_W-1:0] rotate_a_reg;
  reg [LANE_W-1:0] rotate_b_reg;
  reg sparse_a_reg;
  reg pre_capture_reg;
  reg [LANES*LINE_W-1:0] pre_line_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      line_valid_reg  <= 1'b0;
      pre_capture_reg <= 1'b0;
    end else begin
      line_valid_reg  <= s_step_valid;
      pre_capture_reg <= s_pre_valid;
    end
  end

  // The rotation of the A lines changes only on A-load steps and pre-reads,
  // because the A banks keep their last read data in between. A pre-read and
  // an A-load step never share a cycle, so they share the A rotator.
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      line_aload_reg <= 1'b0;
      line_tag_reg <= {TAG_W{1'b0}};
      half_a_reg <= 1'b0;
      half_b_reg <= 1'b0;
      rotate_a_reg <= {LANE_W{1'b0}};
      rotate_b_reg <= {LANE_W{1'b0}};
      sparse_a_reg <= 1'b0;
    end else begin
      if (s_step_valid) begin
        line_aload_reg <= s_step_aload;
        line_tag_reg <= s_step_tag;
        half_b_reg <= s_step_half;
        rotate_b_reg <= s_step_k[LANE_W-1:0];
      end
      if (s_step_valid && s_step_aload) begin
        half_a_reg   <= s_step_half;
        rotate_a_reg <= step_line_a[LANE_W-1:0];
        sparse_a_reg <= step_sparse;
      end else if (s_pre_valid) begin
        half_a_reg   <= s_pre_half;
        rotate_a_reg <= s_pre_line[LANE_W-1:0];
      end
    end
  end

  // Pick the half, then rotate back into lane order with a log shifter:
  // lane i takes bank (i + rotate) mod LANES
  wire [LANES*LINE_W-1:0] rotate_a[0:LANE_W];
  wire [LANES*LINE_W-1:0] rotate_b[0:LANE_W];

  generate
    for (i = 0; i < LANES; i = i + 1) begin : g_half
      assign rotate_a[0][i*LINE_W+:LINE_W] = half_a_reg ? bank_rdata[2*LANES+i] : bank_rdata[i];
      assign rotate_b[0][i*LINE_W+:LINE_W] = half_b_reg ? bank_rdata[3*LANES+i] : bank_rdata[LANES+i];
    end

    for (s = 0; s < ROTATE_STAGES; s = s + 1) begin : g_shift
      localparam integer SHIFT = (1 << s) * LINE_W;
      localparam integer TOTAL = LANES * LINE_W;

      assign rotate_a[s+1] = rotate_a_reg[s] ?
          {rotate_a[s][SHIFT-1:0], rotate_a[s][TOTAL-1:SHIFT]} : rotate_a[s];
      assign rotate_b[s+1] = rotate_b_reg[s] ?
          {rotate_b[s][SHIFT-1:0], rotate_b[s][TOTAL-1:SHIFT]} : rotate_b[s];
    end
  endgenerate

  // Pre-read line, held from the cycle it leaves the banks until the sparse
  // A-load step's lines go out
  always @(posedge clk) begin
    if (pre_capture_reg) begin
      pre_line_reg <= rotate_a[ROTATE_STAGES];
    end
  end

  assign m_line_a = sparse_a_reg ? pre_line_reg : rotate_a[ROTATE_STAGES];
  assign m_line_a2 = rotate_a[ROTATE_STAGES];
  assign m_line_b = rotate_b[ROTATE_STAGES];

  assign m_line_valid = line_valid_reg;
  assign m_line_aload = line_aload_reg;
  assign m_line_tag = line_tag_reg;

  // Scale store. RAM 2 * half + operand holds line {group, slice}, and a step
  // reads its A line at {ti, k} on A-load steps and its B line at {tj, k}.
  wire [FMT_W-1:0] step_fmt_a = s_step_tag[T_FMT_A+:FMT_W];
  wire [FMT_W-1:0] step_fmt_b = s_step_tag[T_FMT_B+:FMT_W];
  wire step_mx_a = (step_fmt_a == FMT_MXE4M3) || (step_fmt_a == FMT_MXE5M2) ||
      (step_fmt_a == FMT_MXFP4);
  wire step_mx_b = (step_fmt_b == FMT_MXE4M3) || (step_fmt_b == FMT_MXE5M2) ||
      (step_fmt_b == FMT_MXFP4);
  wire [SCL_AW-1:0] scale_addr_a = {step_ti, s_step_k};
  wire [SCL_AW-1:0] scale_addr_b = {step_tj, s_step_k};
  wire [SCL_AW-1:0] scale_addr_w = {s_ssw_grp, s_ssw_slice};
  wire [1:0] scale_target = {s_ssw_half, s_ssw_op};

  wire [SCL_RAMS-1:0] scale_read;
  assign scale_read[0] = step_read[0] && step_mx_a;
  assign scale_read[1] = step_read[1] && step_mx_b;
  assign scale_read[2] = step_read[2] && step_mx_a;
  assign scale_read[3] = step_read[3] && step_mx_b;

  // Both scale loads of a half finish before its first step, so compute and
  // the DMA never meet on one RAM. Compute still wins if they do.
  wire scale_blocked = scale_read[scale_target];
  wire scale_write = s_ssw_valid && s_ssw_ready;

  assign s_ssw_ready = port_open && !scale_blocked;

  wire [SCL_LINE_W-1:0] scale_rdata[0:SCL_RAMS-1];

  generate
    for (g = 0; g < SCL_RAMS; g = g + 1) begin : g_scale
      localparam [1:0] TARGET = g;

      wire read = scale_read[g];
      wire write = scale_write && (scale_target == TARGET);
      wire [SCL_AW-1:0] read_addr = (g % 2 == SCL_OP_B) ? scale_addr_b : scale_addr_a;

      tmx_ram_1rw #(
          .DEPTH(SCL_LINES),
          .WIDTH(SCL_LINE_W)
      ) u_ram (
          .clk  (clk),
          .sleep(sleep),
          .en   (read || write),
          .we   (!read),
          .addr (read ? read_addr : scale_addr_w),
          .wdata(s_ssw_data),
          .rdata(scale_rdata[g])
      );
    end
  endgenerate

  assign m_scale_a = half_a_reg ? scale_rdata[2] : scale_rdata[0];
  assign m_scale_b = half_b_reg ? scale_rdata[3] : scale_rdata[1];

  // Index store, one two-port RAM per half holding line {group, sparse
  // slice}. Every sparse step reads line {tj, ks} of its own half, and the
  // data comes out with the B lines.
  wire [IDX_AW-1:0] index_addr_r = {step_tj, s_step_k[SSLICE_W-1:0]};
  wire [IDX_AW-1:0] index_addr_w = {s_isw_grp, s_isw_slice};

  wire [1:0] index_read;
  assign index_read[0] = s_step_valid && step_sparse && !s_step_half;
  assign index_read[1] = s_step_valid && step_sparse && s_step_half;

  // The index tile belongs to the B side of its half, so a write never meets
  // a read of its RAM. Compute still wins if one does.
  wire index_blocked = index_read[s_isw_half];
  wire index_accept = s_isw_valid && s_isw_ready;

  wire [1:0] index_write;
  assign index_write[0] = index_accept && !s_isw_half;
  assign index_write[1] = index_accept && s_isw_half;

  assign s_isw_ready = port_open && !index_blocked;

  wire [IDX_LINE_W-1:0] index_rdata[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_index
      tmx_ram_1r1w #(
          .DEPTH(IDX_LINES),
          .WIDTH(IDX_LINE_W)
      ) u_ram (
          .clk  (clk),
          .sleep(sleep),
          .ren  (index_read[g]),
          .raddr(index_addr_r),
          .rdata(index_rdata[g]),
          .wen  (index_write[g]),
          .waddr(index_addr_w),
          .wdata(s_isw_data)
      );
    end
  endgenerate

  assign m_idx = half_b_reg ? index_rdata[1] : index_rdata[0];

  assign stall_bank = |(s_spw_valid & write_blocked) || (s_ssw_valid && scale_blocked) ||
      (s_isw_valid && index_blocked);

endmodule
