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
  localparam [FRAME_LEN_W-1:0] FRAME_LEN_RESET = FRAME_SLOTS[FRAME_LEN_W-1:0];
  localparam [SLOT_LEN_W-1:0] SLOT_RESET = SLOT_LEN_RESET[SLOT_LEN_W-1:0];
  localparam [SLOT_LEN_W:0] GUARD = SLOT_GUARD[SLOT_LEN_W:0];
  localparam [CHAIN_W:0] CHAINS = N_CHAIN[CHAIN_W:0];
  localparam [IDX_W-1:0] LAST_ENTRY = FRAME_SLOTS[IDX_W-1:0] - 1'b1;
  localparam [SLOT_LEN_W-1:0] CNT_ONE = {{(SLOT_LEN_W - 1) {1'b0}}, 1'b1};
  // timer flags of the first cycle after reset
  localparam [0:0] END_RESET = (SLOT_RESET == CNT_ONE) ? 1'b1 : 1'b0;
  localparam [0:0] GUARD_RESET = (GUARD >= {1'b0, SLOT_RESET}) ? 1'b1 : 1'b0;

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
  integer c;
  integer d;

  // ACTIVE FRAME
  reg sf_mode_q;
  reg [FRAME_LEN_W-1:0] sf_frame_len_q;
  reg [SLOT_LEN_W-1:0] sf_slot_len_q;
  reg [FRAME_SLOTS*ENTRY_W-1:0] sf_table_q;

  // SLOT TIMER
  // The last cycle and the guard point are registered flags, formed one
  // cycle ahead from the next count and the next slot length, so that the
  // owner choice does not start at the counter compare.
  reg [SLOT_LEN_W-1:0] sf_cnt_q;
  reg [IDX_W-1:0] sf_idx_q;
  reg sf_start_q;
  reg sf_end_q;
  reg sf_guard_q;

  wire sf_slot_end = sf_end_q;
  wire [FRAME_LEN_W-1:0] sf_idx_wide = {{(FRAME_LEN_W - IDX_W) {1'b0}}, sf_idx_q};
  wire sf_wrap = (sf_idx_wide + 1'b1 >= sf_frame_len_q) | (sf_idx_q == LAST_ENTRY);
  wire sf_frame_end = sf_slot_end & sf_wrap;
  wire sf_load = sf_frame_end & sf_commit_pend_i;
  wire [IDX_W-1:0] sf_idx_n = sf_wrap ? {IDX_W{1'b0}} : sf_idx_q + 1'b1;

  wire [SLOT_LEN_W-1:0] sf_cnt_n = sf_slot_end ? {SLOT_LEN_W{1'b0}} : sf_cnt_q + 1'b1;
  wire [SLOT_LEN_W-1:0] sf_len_n = sf_load ? sf_slot_len_i[SLOT_LEN_W-1:0] : sf_slot_len_q;
  wire sf_end_n = sf_cnt_n == sf_len_n - 1'b1;
  wire sf_guard_n = {1'b0, sf_cnt_n} + GUARD >= {1'b0, sf_len_n};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_mode_q <= 1'b0;
      sf_frame_len_q <= FRAME_LEN_RESET;
      sf_slot_len_q <= SLOT_RESET;
      sf_table_q <= {FRAME_SLOTS * ENTRY_W{1'b0}};
      sf_cnt_q <= {SLOT_LEN_W{1'b0}};
      sf_idx_q <= {IDX_W{1'b0}};
      sf_start_q <= 1'b1;
      sf_end_q <= END_RESET;
      sf_guard_q <= GUARD_RESET;
    end else begin
      sf_start_q <= sf_slot_end;
      sf_cnt_q   <= sf_cnt_n;
      sf_end_q   <= sf_end_n;
      sf_guard_q <= sf_guard_n;
      if (sf_slot_end) sf_idx_q <= sf_idx_n;
      if (sf_load) begin
        sf_mode_q <= sf_mode_i;
        sf_frame_len_q <= sf_frame_len_i;
        sf_slot_len_q <= sf_slot_len_i[SLOT_LEN_W-1:0];
        sf_table_q <= sf_table_i;
      end
    end
  end

  // ENTRY MATCHES
  // sf_hit_a: entries of the active frame naming chain c, sf_hit_s: the same
  // for the shadow frame. Entries at or above the frame length never match.
  reg [FRAME_SLOTS-1:0] sf_hit_a[0:N_CHAIN-1];
  reg [FRAME_SLOTS-1:0] sf_hit_s[0:N_CHAIN-1];
  reg [FRAME_SLOTS-1:0] sf_from;  // entries at or after the next slot's index
  reg [ENTRY_W-1:0] sf_entry_a;
  reg [ENTRY_W-1:0] sf_entry_s;

  always @(*) begin
    for (i = 0; i < FRAME_SLOTS; i = i + 1) begin
      sf_entry_a = sf_table_q[ENTRY_W*i+:ENTRY_W];
      sf_entry_s = sf_table_i[ENTRY_W*i+:ENTRY_W];
      sf_from[i] = i >= sf_idx_n;
      for (c = 0; c < N_CHAIN; c = c + 1) begin
        sf_hit_a[c][i] = sf_entry_a[ENTRY_VALID] & (sf_entry_a[2:0] == c[CHAIN_W-1:0]) & (i < sf_frame_len_q);
        sf_hit_s[c][i] = sf_entry_s[ENTRY_VALID] & (sf_entry_s[2:0] == c[CHAIN_W-1:0]) & (i < sf_frame_len_i);
      end
    end
  end

  wire [FRAME_SLOTS-1:0] sf_at = sf_from & ~(sf_from << 1);  // the next index
  reg [ENTRY_W-1:0] sf_next_entry;

  always @(*) begin
    sf_next_entry = {ENTRY_W{1'b0}};
    for (i = 0; i < FRAME_SLOTS; i = i + 1) begin
      sf_next_entry = sf_next_entry | ({ENTRY_W{sf_at[i]}} & sf_table_q[ENTRY_W*i+:ENTRY_W]);
    end
  end

  // CHAIN ORDER
  // Bit N_CHAIN*d+c of an order is set when the first entry of chain d comes
  // before the first entry of chain c in the search of the next slot, which
  // runs from the next index to the frame end and then from index 0. The
  // work-conserving owner is the ready chain with an entry that no other
  // ready chain comes before.
  reg [FRAME_SLOTS-1:0] sf_late[0:N_CHAIN-1];
  reg [FRAME_SLOTS-1:0] sf_early[0:N_CHAIN-1];
  reg [FRAME_SLOTS-1:0] sf_late_pre[0:N_CHAIN-1];  // prefix OR, index i and below
  reg [FRAME_SLOTS-1:0] sf_early_pre[0:N_CHAIN-1];
  reg [FRAME_SLOTS-1:0] sf_shadow_pre[0:N_CHAIN-1];
  reg [N_CHAIN-1:0] sf_has_late;
  reg [N_CHAIN-1:0] sf_has_a;
  reg [N_CHAIN-1:0] sf_own_a;
  reg [N_CHAIN*N_CHAIN-1:0] sf_before_a;
  reg [N_CHAIN-1:0] sf_has_s;
  reg [N_CHAIN-1:0] sf_own_s;
  reg [N_CHAIN*N_CHAIN-1:0] sf_before_s;
  reg sf_late_first;
  reg sf_early_first;

  always @(*) begin
    for (c = 0; c < N_CHAIN; c = c + 1) begin
      sf_late[c] = sf_hit_a[c] & sf_from;
      sf_early[c] = sf_hit_a[c] & ~sf_from;
      sf_late_pre[c][0] = sf_late[c][0];
      sf_early_pre[c][0] = sf_early[c][0];
      sf_shadow_pre[c][0] = sf_hit_s[c][0];
      for (i = 1; i < FRAME_SLOTS; i = i + 1) begin
        sf_late_pre[c][i]   = sf_late_pre[c][i-1] | sf_late[c][i];
        sf_early_pre[c][i]  = sf_early_pre[c][i-1] | sf_early[c][i];
        sf_shadow_pre[c][i] = sf_shadow_pre[c][i-1] | sf_hit_s[c][i];
      end
      sf_has_late[c] = |sf_late[c];
      sf_has_a[c] = |sf_hit_a[c];
      sf_has_s[c] = |sf_hit_s[c];
      sf_own_a[c] = |(sf_hit_a[c] & sf_at);
      sf_own_s[c] = sf_hit_s[c][0];
    end

    for (d = 0; d < N_CHAIN; d = d + 1) begin
      for (c = 0; c < N_CHAIN; c = c + 1) begin
        sf_late_first = |(sf_late[d] & ~sf_late_pre[c]);
        sf_early_first = |(sf_early[d] & ~sf_early_pre[c]);
        sf_before_a[N_CHAIN*d+c] = (d != c) &
            (sf_has_late[d] ? sf_late_first : ~sf_has_late[c] & sf_early_first);
        sf_before_s[N_CHAIN*d+c] = (d != c) & (|(sf_hit_s[d] & ~sf_shadow_pre[c]));
      end
    end
  end

  // ORDER REGISTER
  // The active frame only changes at a slot end, so its order is formed
  // during the slot and registered. It is valid from the second cycle of a
  // slot on, so a slot must be at least two cycles long. The shadow order is
  // needed only when a frame commit lands in the last cycle, and it is formed
  // from the shadow of that cycle. Readiness stays out of the register,
  // because an outcome or a register write of the last cycle still changes it.
  reg [N_CHAIN-1:0] sf_has_q;
  reg [N_CHAIN-1:0] sf_own_q;
  reg [N_CHAIN*N_CHAIN-1:0] sf_before_q;
  reg [ENTRY_W-1:0] sf_next_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_has_q <= {N_CHAIN{1'b0}};
      sf_own_q <= {N_CHAIN{1'b0}};
      sf_before_q <= {N_CHAIN * N_CHAIN{1'b0}};
      sf_next_entry_q <= {ENTRY_W{1'b0}};
    end else begin
      sf_has_q <= sf_has_a;
      sf_own_q <= sf_own_a;
      sf_before_q <= sf_before_a;
      sf_next_entry_q <= sf_next_entry;
    end
  end

  // OWNER CHOICE, LAST CYCLE
  wire sf_mode_n = sf_load ? sf_mode_i : sf_mode_q;
  wire [N_CHAIN-1:0] sf_has_n = sf_load ? sf_has_s : sf_has_q;
  wire [N_CHAIN-1:0] sf_own_n = sf_load ? sf_own_s : sf_own_q;
  wire [N_CHAIN*N_CHAIN-1:0] sf_before_n = sf_load ? sf_before_s : sf_before_q;
  wire [ENTRY_W-1:0] sf_entry_n = sf_load ? sf_table_i[ENTRY_W-1:0] : sf_next_entry_q;

  reg [N_CHAIN-1:0] sf_pick;
  reg [N_CHAIN-1:0] sf_blocked;
  reg [CHAIN_W-1:0] sf_next_chain;
  reg [1:0] sf_pick_sb;

  always @(*) begin
    for (c = 0; c < N_CHAIN; c = c + 1) begin
      sf_blocked[c] = 1'b0;
      for (d = 0; d < N_CHAIN; d = d + 1) begin
        sf_blocked[c] = sf_blocked[c] | (sf_ready_i[d] & sf_before_n[N_CHAIN*d+c]);
      end
      // strict mode takes the slot's own entry only
      sf_pick[c] = sf_ready_i[c] & (sf_mode_n ? sf_has_n[c] & ~sf_blocked[c] : sf_own_n[c]);
    end
    sf_next_chain = {CHAIN_W{1'b0}};
    sf_pick_sb = 2'd0;
    for (c = 0; c < N_CHAIN; c = c + 1) begin
      sf_next_chain = sf_next_chain | ({CHAIN_W{sf_pick[c]}} & c[CHAIN_W-1:0]);
      sf_pick_sb = sf_pick_sb | ({2{sf_pick[c]}} & sf_next_sb_i[2*c+:2]);
    end
  end

  wire sf_next_valid = |sf_pick;
  wire sf_entry_valid_n = sf_entry_n[ENTRY_VALID] & ({1'b0, sf_entry_n[2:0]} < CHAINS);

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
      sf_owner_chain_q <= sf_next_chain;
      sf_owner_sb_q <= sf_pick_sb;
      sf_entry_valid_q <= sf_entry_valid_n;
      sf_entry_chain_q <= sf_entry_n[2:0];
    end
  end

  assign sf_take_o = {N_CHAIN{sf_slot_end}} & sf_pick;
  assign sf_commit_done_o = sf_load;
  assign sf_slot_start_o = sf_start_q;
  assign sf_slot_end_o = sf_slot_end;
  assign sf_guard_o = sf_guard_q;
  assign sf_slot_idx_o = sf_idx_q;
  assign sf_owner_valid_o = sf_owner_valid_q;
  assign sf_owner_chain_o = sf_owner_chain_q;
  assign sf_owner_sb_o = sf_owner_sb_q;
  assign sf_entry_valid_o = sf_entry_valid_q;
  assign sf_entry_chain_o = sf_entry_chain_q;
endmodule
