// Prior C writes against the steps of the accumulator, from a shadow of the
// step stream and the bank writes.
module tmx_acc_prior_sva (
    clk,
    rst_n,
    flush,
    s_gs_valid,
    s_gs_tag,
    write_valid,
    write_final,
    write_ram,
    write_entry,
    pc_wen,
    pc_waddr,
    pc_done,
    pc_entry
);

  parameter integer LANES = 8;
  parameter integer SPM_KB = 128;

  `include "tmx_defs.vh"

  localparam integer STAGES = 10;
  localparam integer ENTRIES = SUB * SUB;
  localparam integer PAIRS = (NLANE > 1) ? NLANE / 2 : 1;

  input logic clk;
  input logic rst_n;
  input logic flush;
  input logic s_gs_valid;
  input logic [TAG_W-1:0] s_gs_tag;
  input logic write_valid;
  input logic write_final;
  input logic write_ram;
  input logic [ENTRY_W-1:0] write_entry;
  input logic [2*PAIRS-1:0] pc_wen;
  input logic [ENTRY_W-2:0] pc_waddr;
  input logic pc_done;
  input logic [ENTRY_W-1:0] pc_entry;

  wire [ENTRY_W-1:0] entry = {s_gs_tag[T_TI+:SUB_W], s_gs_tag[T_TJ+:SUB_W]};
  wire init = s_gs_tag[T_INIT];
  wire prior_init = s_gs_valid && init && (s_gs_tag[T_INITSEL+:2] == INIT_PRIOR);
  wire [LANES-1:0] rowm = s_gs_tag[T_ROWM+:LANES];

  // Bank write of the prior C beat, decoded back to entry and lane row
  logic pc_any;
  logic pc_half;
  logic [LANE_W-1:0] pc_row;

  always_comb begin
    pc_any = 1'b0;
    pc_half = 1'b0;
    pc_row = '0;
    for (int b = 0; b < 2 * PAIRS; b++) begin
      if (pc_wen[b]) begin
        pc_any = 1'b1;
        pc_half = b[0];
        pc_row = LANE_W'((b / 2 * 2) / LANES);
      end
    end
  end

  wire [ENTRY_W-1:0] pc_write_entry = {pc_waddr, pc_half};

  // Shadow of entry use and of the lane rows of C written since a first
  // update last took them. An entry is in use while more first updates than
  // finals have passed it, counting a first update at its arrival and a final
  // at the write stage.
  int opens[ENTRIES];
  int closes[ENTRIES];
  logic [LANES-1:0] c_rows[ENTRIES];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int e = 0; e < ENTRIES; e++) begin
        opens[e] <= 0;
        closes[e] <= 0;
        c_rows[e] <= '0;
      end
    end else begin
      if (s_gs_valid && init) opens[entry] <= opens[entry] + 1;
      if (write_valid && write_final) closes[write_entry] <= closes[write_entry] + 1;
      // The first beat of a block of C starts a new set of rows
      if (pc_any && pc_write_entry == '0 && pc_row == '0) begin
        for (int e = 0; e < ENTRIES; e++) c_rows[e] <= '0;
        c_rows[0] <= LANES'(1);
      end else begin
        if (prior_init) c_rows[entry] <= '0;
        if (pc_any) c_rows[pc_write_entry][pc_row] <= 1'b1;
      end
    end
  end

  // One beat writes one half in one lane row
  a_prior_one_half :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pc_any |-> ((pc_wen & {PAIRS{pc_half ? 2'b01 : 2'b10}}) == '0))
  else $error("tmx_acc: prior C beat writes both entry halves");

  a_prior_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pc_any |-> (opens[pc_write_entry] == closes[pc_write_entry]))
  else $error("tmx_acc: prior C written into entry %0d before its final step", pc_write_entry);

  a_prior_slot :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pc_any |-> !(write_ram && (write_entry[0] == pc_half)))
  else $error("tmx_acc: prior C write on a half that a step writes");

  a_prior_read :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      (pc_any && s_gs_valid) |-> (entry != pc_write_entry))
  else $error("tmx_acc: prior C write to entry %0d while a step reads it", pc_write_entry);

  a_prior_first :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      prior_init |-> ((rowm & ~c_rows[entry]) == '0))
  else $error("tmx_acc: first update of entry %0d before its prior C (rows %b of %b)",
              entry, c_rows[entry], rowm);

  // An entry is reported once every lane row of its C is in the bank
  a_prior_done_rows :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pc_done |-> (c_rows[pc_entry] == '1))
  else $error("tmx_acc: entry %0d reported with C rows %b", pc_entry, c_rows[pc_entry]);

endmodule

bind tmx_acc tmx_acc_prior_sva #(
    .LANES (LANES),
    .SPM_KB(SPM_KB)
) u_acc_prior_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .s_gs_valid (arrive),
    .s_gs_tag   (s_gs_tag),
    .write_valid(write_valid),
    .write_final(write_final),
    .write_ram  (write_ram),
    .write_entry(write_entry),
    .pc_wen     (pc_wen),
    .pc_waddr   (pc_waddr),
    .pc_done    (m_pc_done),
    .pc_entry   (m_pc_entry)
);
