// AXI4-Lite register file. We take a write only when AW and W are both valid
// and a read as soon as AR is valid, so every address and data handshake ends
// in the cycle its valids are seen and tmx_pmu can close the port whenever no
// valid is pending. Ring settings are written to shadow copies that tmx_cmd
// commits between jobs, and status, interrupt and counters follow event inputs.
module tmx_csr #(
    parameter integer LANES  = 8,
    parameter integer SPM_KB = 128
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    port_closed,
    axil_busy,
    drain_active,
    cfg_enable,
    cfg_ring_base,
    cfg_ring_size,
    cfg_tail,
    cfg_idle_delay,
    ctl_abort,
    ctl_restart,
    head_wr_valid,
    head_wr_data,
    cfg_commit,
    ring_head,
    cmd_busy,
    cmd_halted,
    quiesced,
    ev_done,
    ev_error,
    ev_abort,
    err_code,
    err_index,
    err_addr,
    stall,
    skip_valid,
    skip_count,
    irq
);

  `include "tmx_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_AW-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AXIL_DW-1:0] s_axil_wdata;
  input wire [AXIL_DW/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AXIL_AW-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AXIL_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  input wire port_closed;
  output wire axil_busy;
  input wire drain_active;

  output wire cfg_enable;
  output wire [AXI_AW-1:0] cfg_ring_base;
  output wire [RING_W-1:0] cfg_ring_size;
  output wire [RING_W-1:0] cfg_tail;
  output wire [15:0] cfg_idle_delay;
  output wire ctl_abort;
  output wire ctl_restart;
  output wire head_wr_valid;
  output wire [RING_W-1:0] head_wr_data;
  input wire cfg_commit;

  input wire [RING_W-1:0] ring_head;
  input wire cmd_busy;
  input wire cmd_halted;
  input wire quiesced;
  input wire ev_done;
  input wire ev_error;
  input wire ev_abort;
  input wire [ERR_W-1:0] err_code;
  input wire [RING_W-1:0] err_index;
  input wire [AXI_AW-1:0] err_addr;

  input wire [STALL_CAUSES-1:0] stall;
  input wire skip_valid;
  input wire [7:0] skip_count;

  output wire irq;

  // Register offsets
  localparam [AXIL_AW-1:0] REG_ID = 12'h000;
  localparam [AXIL_AW-1:0] REG_CONFIG = 12'h004;
  localparam [AXIL_AW-1:0] REG_CTRL = 12'h008;
  localparam [AXIL_AW-1:0] REG_STATUS = 12'h00C;
  localparam [AXIL_AW-1:0] REG_RING_BASE_LO = 12'h010;
  localparam [AXIL_AW-1:0] REG_RING_BASE_HI = 12'h014;
  localparam [AXIL_AW-1:0] REG_RING_SIZE = 12'h018;
  localparam [AXIL_AW-1:0] REG_RING_HEAD = 12'h01C;
  localparam [AXIL_AW-1:0] REG_RING_TAIL = 12'h020;
  localparam [AXIL_AW-1:0] REG_IRQ_STATUS = 12'h024;
  localparam [AXIL_AW-1:0] REG_IRQ_ENABLE = 12'h028;
  localparam [AXIL_AW-1:0] REG_ERR_CODE = 12'h02C;
  localparam [AXIL_AW-1:0] REG_ERR_INDEX = 12'h030;
  localparam [AXIL_AW-1:0] REG_ERR_ADDR_LO = 12'h034;
  localparam [AXIL_AW-1:0] REG_ERR_ADDR_HI = 12'h038;
  localparam [AXIL_AW-1:0] REG_IDLE_DELAY = 12'h03C;
  localparam [AXIL_AW-1:0] REG_CNT_CTRL = 12'h040;
  localparam [AXIL_AW-1:0] REG_CNT_BUSY = 12'h044;
  localparam [AXIL_AW-1:0] REG_CNT_STALL = 12'h048;  // one word per cause
  localparam [AXIL_AW-1:0] REG_CNT_ZERO_SKIP = 12'h058;
  localparam [AXIL_AW-1:0] REG_CNT_JOBS = 12'h05C;

  localparam [31:0] ID_VALUE = 32'h544D_5811;  // "TMX", release 1.1
  localparam [15:0] IDLE_DELAY_RESET = 16'd256;
  localparam integer IRQ_W = 3;
  localparam integer CNT_W = 32;
  localparam integer WORD_W = AXIL_AW - 2;

  localparam integer BLK_LOG2 = $clog2(BLK);
  localparam integer SLICES_LOG2 = $clog2(SLICES);
  localparam [7:0] CONFIG_LANES = LANES[7:0];
  localparam [15:0] CONFIG_SPM_KB = SPM_KB[15:0];
  localparam [3:0] CONFIG_BLK_LOG2 = BLK_LOG2[3:0];
  localparam [3:0] CONFIG_SLICES_LOG2 = SLICES_LOG2[3:0];
  localparam [31:0] CONFIG_VALUE = {
    CONFIG_SLICES_LOG2, CONFIG_BLK_LOG2, CONFIG_SPM_KB, CONFIG_LANES
  };

  // Bus state
  reg bvalid_reg;
  reg rvalid_reg;
  reg [31:0] rdata_reg;

  // Control and ring
  reg enable_reg;
  reg abort_reg;
  reg restart_reg;
  reg head_wr_valid_reg;
  reg [15:0] head_wr_data_reg;
  reg [15:0] tail_reg;

  // Shadow and active configuration
  reg [31:6] base_lo_shadow_reg;
  reg [7:0] base_hi_shadow_reg;
  reg [15:0] size_shadow_reg;
  reg [15:0] idle_delay_shadow_reg;
  reg [39:6] base_reg;
  reg [15:0] size_reg;
  reg [15:0] idle_delay_reg;

  // Interrupt and syndrome
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_reg;
  reg [ERR_W-1:0] err_code_reg;
  reg [RING_W-1:0] err_index_reg;
  reg [AXI_AW-1:0] err_addr_reg;

  // Counters
  reg [CNT_W-1:0] cnt_busy_reg;
  reg [CNT_W-1:0] cnt_stall_reg[0:STALL_CAUSES-1];
  reg [CNT_W-1:0] cnt_skip_reg;
  reg [CNT_W-1:0] cnt_jobs_reg;
  reg [RING_W-1:0] head_seen_reg;
  reg busy_seen_reg;

  // Handshakes. Every ready and valid is gated with rst_n so that the port is
  // quiet from the first reset cycle, before the flops clear at its edge.
  wire port_open = rst_n && !port_closed;
  wire write_fire = s_axil_awvalid && s_axil_wvalid && !bvalid_reg && port_open;
  wire read_ready = !rvalid_reg && port_open;
  wire read_fire = s_axil_arvalid && read_ready;

  assign s_axil_awready = write_fire;
  assign s_axil_wready  = write_fire;
  assign s_axil_bvalid  = bvalid_reg && rst_n;
  assign s_axil_bresp   = AXI_RESP_OKAY;
  assign s_axil_arready = read_ready;
  assign s_axil_rvalid  = rvalid_reg && rst_n;
  assign axil_busy      = bvalid_reg || rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = AXI_RESP_OKAY;

  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid_reg <= 1'b0;
      rvalid_reg <= 1'b0;
    end else begin
      if (write_fire) begin
        bvalid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
      if (read_fire) begin
        rvalid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // Write decode
  wire [WORD_W-1:0] write_word = s_axil_awaddr[AXIL_AW-1:2];
  wire [AXIL_DW-1:0] wdata = s_axil_wdata;
  wire [3:0] wstrb = s_axil_wstrb;
  wire write_ctrl = write_fire && (write_word == REG_CTRL[AXIL_AW-1:2]);
  wire write_base_lo = write_fire && (write_word == REG_RING_BASE_LO[AXIL_AW-1:2]);
  wire write_base_hi = write_fire && (write_word == REG_RING_BASE_HI[AXIL_AW-1:2]);
  wire write_size = write_fire && (write_word == REG_RING_SIZE[AXIL_AW-1:2]);
  wire write_head = write_fire && (write_word == REG_RING_HEAD[AXIL_AW-1:2]) && (|wstrb[1:0]);
  wire write_tail = write_fire && (write_word == REG_RING_TAIL[AXIL_AW-1:2]);
  wire write_irq_status = write_fire && (write_word == REG_IRQ_STATUS[AXIL_AW-1:2]);
  wire write_irq_enable = write_fire && (write_word == REG_IRQ_ENABLE[AXIL_AW-1:2]);
  wire write_idle_delay = write_fire && (write_word == REG_IDLE_DELAY[AXIL_AW-1:2]);
  wire write_cnt_ctrl = write_fire && (write_word == REG_CNT_CTRL[AXIL_AW-1:2]);

  wire [RING_W-1:0] head_merged = {
    wstrb[1] ? wdata[15:8] : ring_head[15:8], wstrb[0] ? wdata[7:0] : ring_head[7:0]
  };

  // Control, ring and configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg            <= 1'b0;
      abort_reg             <= 1'b0;
      restart_reg           <= 1'b0;
      head_wr_valid_reg     <= 1'b0;
      head_wr_data_reg      <= {RING_W{1'b0}};
      tail_reg              <= {RING_W{1'b0}};
      base_lo_shadow_reg    <= 26'd0;
      base_hi_shadow_reg    <= 8'd0;
      size_shadow_reg       <= {RING_W{1'b0}};
      idle_delay_shadow_reg <= IDLE_DELAY_RESET;
      base_reg              <= 34'd0;
      size_reg              <= {RING_W{1'b0}};
      idle_delay_reg        <= IDLE_DELAY_RESET;
    end else begin
      abort_reg         <= write_ctrl && wstrb[0] && wdata[1];
      restart_reg       <= write_ctrl && wstrb[0] && wdata[2];
      head_wr_valid_reg <= write_head;
      if (write_ctrl && wstrb[0]) begin
        enable_reg <= wdata[0];
      end
      if (write_head) begin
        head_wr_data_reg <= head_merged;
      end
      if (write_tail && wstrb[0]) begin
        tail_reg[7:0] <= wdata[7:0];
      end
      if (write_tail && wstrb[1]) begin
        tail_reg[15:8] <= wdata[15:8];
      end
      if (write_base_lo && wstrb[0]) begin
        base_lo_shadow_reg[7:6] <= wdata[7:6];
      end
      if (write_base_lo && wstrb[1]) begin
        base_lo_shadow_reg[15:8] <= wdata[15:8];
      end
      if (write_base_lo && wstrb[2]) begin
        base_lo_shadow_reg[23:16] <= wdata[23:16];
      end
      if (write_base_lo && wstrb[3]) begin
        base_lo_shadow_reg[31:24] <= wdata[31:24];
      end
      if (write_base_hi && wstrb[0]) begin
        base_hi_shadow_reg <= wdata[7:0];
      end
      if (write_size && wstrb[0]) begin
        size_shadow_reg[7:0] <= wdata[7:0];
      end
      if (write_size && wstrb[1]) begin
        size_shadow_reg[15:8] <= wdata[15:8];
      end
      if (write_idle_delay && wstrb[0]) begin
        idle_delay_shadow_reg[7:0] <= wdata[7:0];
      end
      if (write_idle_delay && wstrb[1]) begin
        idle_delay_shadow_reg[15:8] <= wdata[15:8];
      end

      // A write meeting a commit lands in the shadow and goes out with the next commit
      if (cfg_commit) begin
        base_reg       <= {base_hi_shadow_reg, base_lo_shadow_reg};
        size_reg       <= size_shadow_reg;
        idle_delay_reg <= idle_delay_shadow_reg;
      end
    end
  end

  assign cfg_enable     = enable_reg;
  assign cfg_ring_base  = {base_reg, 6'd0};
  assign cfg_ring_size  = size_reg;
  assign cfg_tail       = tail_reg;
  assign cfg_idle_delay = idle_delay_reg;
  assign ctl_abort      = abort_reg;
  assign ctl_restart    = restart_reg;
  assign head_wr_valid  = head_wr_valid_reg;
  assign head_wr_data   = head_wr_data_reg;

  // Interrupt status, set wins over clear
  wire [IRQ_W-1:0] irq_set = {ev_abort, ev_error, ev_done};
  wire [IRQ_W-1:0] irq_clear = (write_irq_status && wstrb[0]) ? wdata[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_set;
  wire [IRQ_W-1:0] irq_enable_next =
      (write_irq_enable && wstrb[0]) ? wdata[IRQ_W-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
      err_code_reg   <= ERR_NONE;
      err_index_reg  <= {RING_W{1'b0}};
      err_addr_reg   <= {AXI_AW{1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;
      irq_enable_reg <= irq_enable_next;
      irq_reg        <= |(irq_status_next & irq_enable_next);
      if (ev_error || ev_abort) begin
        err_code_reg  <= err_code;
        err_index_reg <= err_index;
        err_addr_reg  <= err_addr;
      end
    end
  end

  assign irq = irq_reg && rst_n;

  // Counters
  wire cnt_clear = write_cnt_ctrl && wstrb[0] && wdata[0];

  // The head moves on a retire, which needs a job in flight, or on a head
  // write, which tmx_cmd takes only while none is. So a head change that
  // follows a busy cycle is a retire.
  wire job_retired = (ring_head != head_seen_reg) && busy_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_seen_reg <= {RING_W{1'b0}};
      busy_seen_reg <= 1'b0;
    end else begin
      head_seen_reg <= ring_head;
      busy_seen_reg <= cmd_busy;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || cnt_clear) begin
      cnt_busy_reg <= {CNT_W{1'b0}};
      cnt_skip_reg <= {CNT_W{1'b0}};
      cnt_jobs_reg <= {CNT_W{1'b0}};
    end else begin
      if (cmd_busy) begin
        cnt_busy_reg <= cnt_busy_reg + 1'b1;
      end
      if (skip_valid) begin
        cnt_skip_reg <= cnt_skip_reg + {{(CNT_W - 8) {1'b0}}, skip_count};
      end
      if (job_retired) begin
        cnt_jobs_reg <= cnt_jobs_reg + 1'b1;
      end
    end
  end

  genvar cause;
  generate
    for (cause = 0; cause < STALL_CAUSES; cause = cause + 1) begin : g_stall
      always @(posedge clk) begin
        if (!rst_n || cnt_clear) begin
          cnt_stall_reg[cause] <= {CNT_W{1'b0}};
        end else if (stall[cause]) begin
          cnt_stall_reg[cause] <= cnt_stall_reg[cause] + 1'b1;
        end
      end
    end
  endgenerate

  // Read mux
  wire pending = (ring_head != tail_reg);
  wire [31:0] status_value = {27'd0, drain_active, pending, quiesced, cmd_halted, cmd_busy};
  wire [WORD_W-1:0] read_word = s_axil_araddr[AXIL_AW-1:2];
  wire [WORD_W-1:0] stall_word = REG_CNT_STALL[AXIL_AW-1:2];
  reg [31:0] read_value;
  integer i;

  always @(*) begin
    read_value = 32'd0;
    case (s_axil_araddr[AXIL_AW-1:2])
      REG_ID[AXIL_AW-1:2]:            read_value = ID_VALUE;
      REG_CONFIG[AXIL_AW-1:2]:        read_value = CONFIG_VALUE;
      REG_CTRL[AXIL_AW-1:2]:          read_value = {31'd0, enable_reg};
      REG_STATUS[AXIL_AW-1:2]:        read_value = status_value;
      REG_RING_BASE_LO[AXIL_AW-1:2]:  read_value = {base_lo_shadow_reg, 6'd0};
      REG_RING_BASE_HI[AXIL_AW-1:2]:  read_value = {24'd0, base_hi_shadow_reg};
      REG_RING_SIZE[AXIL_AW-1:2]:     read_value = {16'd0, size_shadow_reg};
      REG_RING_HEAD[AXIL_AW-1:2]:     read_value = {16'd0, ring_head};
      REG_RING_TAIL[AXIL_AW-1:2]:     read_value = {16'd0, tail_reg};
      REG_IRQ_STATUS[AXIL_AW-1:2]:    read_value = {29'd0, irq_status_reg};
      REG_IRQ_ENABLE[AXIL_AW-1:2]:    read_value = {29'd0, irq_enable_reg};
      REG_ERR_CODE[AXIL_AW-1:2]:      read_value = {28'd0, err_code_reg};
      REG_ERR_INDEX[AXIL_AW-1:2]:     read_value = {16'd0, err_index_reg};
      REG_ERR_ADDR_LO[AXIL_AW-1:2]:   read_value = err_addr_reg[31:0];
      REG_ERR_ADDR_HI[AXIL_AW-1:2]:   read_value = {24'd0, err_addr_reg[39:32]};
      REG_IDLE_DELAY[AXIL_AW-1:2]:    read_value = {16'd0, idle_delay_shadow_reg};
      REG_CNT_BUSY[AXIL_AW-1:2]:      read_value = cnt_busy_reg;
      REG_CNT_ZERO_SKIP[AXIL_AW-1:2]: read_value = cnt_skip_reg;
      REG_CNT_JOBS[AXIL_AW-1:2]:      read_value = cnt_jobs_reg;
      default: begin
        for (i = 0; i < STALL_CAUSES; i = i + 1) begin
          if (read_word == stall_word + i[WORD_W-1:0]) begin
            read_value = cnt_stall_reg[i];
          end
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (read_fire) begin
      rdata_reg <= read_value;
    end
  end

  // Protection and byte-offset bits carry no meaning here
  wire unused_bits = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule
