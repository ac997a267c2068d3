// Frame table, slot timer and owner register of the scheduler.
module fuj_sched_frame #(
    parameter integer N_CHAIN = 8,
    parameter integer FRAME_SLOTS = 32,
    parameter integer SLOT_LEN_W = 17,
    parameter integer SLOT_LEN_RESET = 40960,
    parameter integer SLOT_GUARD = 8
) (
    clk,
    rst_n,
    sf_mode_i,
    sf_frame_len_i,
    sf_slot_len_i,
    sf_table_i,
    sf_commit_pend_i,
    sf_commit_done_o,
    sf_ready_i,
    sf_next_sb_i,
    sf_slot_start_o,
    sf_slot_end_o,
    sf_guard_o,
    sf_slot_idx_o,
    sf_take_o,
    sf_owner_valid_o,
    sf_owner_chain_o,
    sf_owner_sb_o,
    sf_entry_valid_o,
    sf_entry_chain_o
);
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"

  localparam integer ENTRY_W = FUJ_FRAME_ENTRY_W;
  localparam integer IDX_W = FUJ_SLOT_IDX_W;
  localparam integer FRAME_LEN_W = 6;
  localparam integer REG_SLOT_W = 17;
  localparam integer CHAIN_W = 3;
  localparam integer ENTRY_VALID = 3;  // entry field [3], chain in [2:0]
  localparam integer CHAIN_SPAN = 8;  // chains an entry can name
  localparam [FRAME_LEN_W-1:0] FRAME_LEN_RESET = FRAME_SLOTS[FRAME_LEN_W-1:0];
  localparam [SLOT_LEN_W-1:0] SLOT_RESET = SLOT_LEN_RESET[SLOT_LEN_W-1:0];
  localparam [SLOT_LEN_W:0] GUARD = SLOT_GUARD[SLOT_LEN_W:0];
  localparam [IDX_W-1:0] LAST_ENTRY = FRAME_SLOTS[IDX_W-1:0] - 1'b1;
  localparam [CHAIN_W:0] CHAINS = N_CHAIN[CHAIN_W:0];

  input wire clk;
  input wire rst_n;

  // shadow frame from the register file
  input wire sf_mode_i;
  input wire [FRAME_LEN_W-1:0] sf_frame_len_i;
  // Only SLOT_LEN_W bits are kept; the proofs run with a narrower timer.
  // verilator lint_off UNUSEDSIGNAL
  input wire [REG_SLOT_W-1:0] sf_slot_len_i;
  // verilator lint_on UNUSEDSIGNAL
  input wire [FRAME_SLOTS*ENTRY_W-1:0] sf_table_i;
  input wire sf_commit_pend_i;
  output wire sf_commit_done_o;

  // chain readiness for the next slot, valid in the last cycle of a slot
  input wire [N_CHAIN-1:0] sf_ready_i;
  input wire [N_CHAIN*2-1:0] sf_next_sb_i;

  // slot timing
  output wire sf_slot_start_o;
  output wire sf_slot_end_o;
  output wire sf_guard_o;
  output wire [IDX_W-1:0] sf_slot_idx_o;

  // owner
  output wire [N_CHAIN-1:0] sf_take_o;  // chain owns the next slot
  output wire sf_owner_valid_o;
  output wire [CHAIN_W-1:0] sf_owner_chain_o;
  output wire [1:0] sf_owner_sb_o;
  output wire sf_entry_valid_o;  // entry of this slot names a built chain
  output wire [CHAIN_W-1:0] sf_entry_chain_o;

  integer i;

  // ACTIVE FRAME
  reg sf_mode_q;
  reg [FRAME_LEN_W-1:0] sf_frame_len_q;
  reg [SLOT_LEN_W-1:0] sf_slot_len_q;
  reg [FRAME_SLOTS*ENTRY_W-1:0] sf_table_q;

  // SLOT TIMER
  reg [SLOT_LEN_W-1:0] sf_cnt_q;
  reg [IDX_W-1:0] sf_idx_q;
  reg sf_start_q;

  wire sf_slot_end = sf_cnt_q == sf_slot_len_q - 1'b1;
  wire [SLOT_LEN_W:0] sf_cnt_guard = {1'b0, sf_cnt_q} + GUARD;
  wire [FRAME_LEN_W-1:0] sf_idx_wide = {{(FRAME_LEN_W - IDX_W) {1'b0}}, sf_idx_q};
  wire sf_frame_end = sf_slot_end & ((sf_idx_wide + 1'b1 >= sf_frame_len_q) | (sf_idx_q == LAST_ENTRY));
  wire sf_load = sf_frame_end & sf_commit_pend_i;

  // NEXT SLOT
  // The entry and readiness for the next slot are formed in the last cycle of
  // the current one, from the shadow frame when a commit lands there.
  wire sf_mode_n = sf_load ? sf_mode_i : sf_mode_q;
  wire [FRAME_LEN_W-1:0] sf_frame_len_n = sf_load ? sf_frame_len_i : sf_frame_len_q;
  wire [FRAME_SLOTS*ENTRY_W-1:0] sf_table_n = sf_load ? sf_table_i : sf_table_q;
  wire [IDX_W-1:0] sf_idx_n = sf_frame_end ? {IDX_W{1'b0}} : sf_idx_q + 1'b1;

  reg [FRAME_SLOTS-1:0] sf_ok;
  reg [FRAME_SLOTS-1:0] sf_from;
  reg [FRAME_SLOTS-1:0] sf_pick;
  reg [FRAME_SLOTS-1:0] sf_found;
  reg [CHAIN_W-1:0] sf_pick_chain;
  reg [ENTRY_W-1:0] sf_entry;
  reg [ENTRY_W-1:0] sf_own_entry;
  reg [1:0] sf_pick_sb;
  reg [CHAIN_SPAN-1:0] sf_ready_all;
  reg [CHAIN_SPAN*2-1:0] sf_next_sb_all;

  // An entry may name any of eight chains, so the readiness is widened.
  always @(*) begin
    sf_ready_all   = {CHAIN_SPAN{1'b0}};
    sf_next_sb_all = {CHAIN_SPAN * 2{1'b0}};
    for (i = 0; i < N_CHAIN; i = i + 1) begin
      sf_ready_all[i] = sf_ready_i[i];
      sf_next_sb_all[2*i+:2] = sf_next_sb_i[2*i+:2];
    end
  end

  always @(*) begin
    for (i = 0; i < FRAME_SLOTS; i = i + 1) begin
      sf_entry = sf_table_n[ENTRY_W*i+:ENTRY_W];
      sf_ok[i] = sf_entry[ENTRY_VALID] & ({1'b0, sf_entry[2:0]} < CHAINS) &
          sf_ready_all[sf_entry[2:0]] & (i < sf_frame_len_n);
      sf_from[i] = i >= sf_idx_n;
    end
  end

  // First ready entry at or after the slot's own entry, else the first one
  // from the frame start.
  wire [FRAME_SLOTS-1:0] sf_at = sf_from & ~(sf_from << 1);  // the slot's own entry
  wire [FRAME_SLOTS-1:0] sf_ok_late = sf_ok & sf_from;
  wire [FRAME_SLOTS-1:0] sf_cand = (|sf_ok_late) ? sf_ok_late : sf_ok;

  always @(*) begin
    sf_found[0] = 1'b0;
    sf_pick[0]  = sf_cand[0];
    for (i = 1; i < FRAME_SLOTS; i = i + 1) begin
      sf_found[i] = sf_found[i-1] | sf_cand[i-1];
      sf_pick[i]  = sf_cand[i] & ~sf_found[i];
    end
    sf_pick_chain = {CHAIN_W{1'b0}};
    for (i = 0; i < FRAME_SLOTS; i = i + 1) begin
      sf_pick_chain = sf_pick_chain | ({CHAIN_W{sf_pick[i]}} & sf_table_n[ENTRY_W*i+:CHAIN_W]);
    end
    sf_own_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < FRAME_SLOTS; i = i + 1) begin
      sf_own_entry = sf_own_entry | ({ENTRY_W{sf_at[i]}} & sf_table_n[ENTRY_W*i+:ENTRY_W]);
    end
  end

  // strict mode takes the slot's own entry only
  wire sf_own_ok = |(sf_ok & sf_at);
  wire sf_next_valid = sf_mode_n ? |sf_ok : sf_own_ok;
  wire [CHAIN_W-1:0] sf_next_chain = sf_mode_n ? sf_pick_chain : sf_own_entry[2:0];
  wire sf_entry_valid_n = sf_own_entry[ENTRY_VALID] & ({1'b0, sf_own_entry[2:0]} < CHAINS);

  always @(*) begin
    sf_pick_sb = sf_next_sb_all[2*sf_next_chain+:2];
  end

  // TIMER AND FRAME REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_mode_q <= 1'b0;
      sf_frame_len_q <= FRAME_LEN_RESET;
      sf_slot_len_q <= SLOT_RESET;
      sf_table_q <= {FRAME_SLOTS * ENTRY_W{1'b0}};
      sf_cnt_q <= {SLOT_LEN_W{1'b0}};
      sf_idx_q <= {IDX_W{1'b0}};
      sf_start_q <= 1'b1;
    end else begin
      sf_start_q <= sf_slot_end;
      if (sf_slot_end) begin
        sf_cnt_q <= {SLOT_LEN_W{1'b0}};
        sf_idx_q <= sf_idx_n;
      end else begin
        sf_cnt_q <= sf_cnt_q + 1'b1;
      end
      if (sf_load) begin
        sf_mode_q <= sf_mode_i;
        sf_frame_len_q <= sf_frame_len_i;
        sf_slot_len_q <= sf_slot_len_i[SLOT_LEN_W-1:0];
        sf_table_q <= sf_table_i;
      end
    end
  end

  // OWNER
  // The first slot after reset has no owner, because every entry resets empty.
  reg sf_owner_valid_q;
  reg [CHAIN_W-1:0] sf_owner_chain_q;
  reg [1:0] sf_owner_sb_q;
  reg sf_entry_valid_q;
  reg [CHAIN_W-1:0] sf_entry_chain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_owner_valid_q <= 1'b0;
      sf_owner_chain_q <= {CHAIN_W{1'b0}};
      sf_owner_sb_q <= 2'd0;
      sf_entry_valid_q <= 1'b0;
      sf_entry_chain_q <= {CHAIN_W{1'b0}};
    end else if (sf_slot_end) begin
      sf_owner_valid_q <= sf_next_valid;
      sf_owner_chain_q <= sf_next_valid ? sf_next_chain : {CHAIN_W{1'b0}};
      sf_owner_sb_q <= sf_next_valid ? sf_pick_sb : 2'd0;
      sf_entry_valid_q <= sf_entry_valid_n;
      sf_entry_chain_q <= sf_own_entry[2:0];
    end
  end

  genvar c;
  generate
    for (c = 0; c < N_CHAIN; c = c + 1) begin : g_take
      assign sf_take_o[c] = sf_slot_end & sf_next_valid & (sf_next_chain == c);
    end
  endgenerate

  assign sf_commit_done_o = sf_load;
  assign sf_slot_start_o = sf_start_q;
  assign sf_slot_end_o = sf_slot_end;
  assign sf_guard_o = sf_cnt_guard >= {1'b0, sf_slot_len_q};
  assign sf_slot_idx_o = sf_idx_q;
  assign sf_owner_valid_o = sf_owner_valid_q;
  assign sf_owner_chain_o = sf_owner_chain_q;
  assign sf_owner_sb_o = sf_owner_sb_q;
  assign sf_entry_valid_o = sf_entry_valid_q;
  assign sf_entry_chain_o = sf_entry_chain_q;
endmodule
