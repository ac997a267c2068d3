// Formal harness of the coefficient banks: four chains on one free solver bus, immediate assertions.
module fuj_coef_bank_fv #(
    parameter integer N_INST = 4,
    parameter integer INST_W = 2,
    parameter integer CFR_EN = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [N_INST-1:0] adv_i,
    input wire [N_INST-1:0] even_i,
    input wire [N_INST-1:0] adapt_active_i,
    input wire [N_INST-1:0] sw_wr_i,
    input wire [N_INST*2-1:0] sw_sb_i,
    input wire [N_INST-1:0] sw_bank_i,
    input wire [N_INST*4-1:0] sw_idx_i,
    input wire [N_INST*32-1:0] sw_data_i,
    input wire [N_INST*4-1:0] sw_swap_i,
    input wire [N_INST*4-1:0] hw_swap_i,
    input wire [N_INST*4-1:0] rollback_i,
    input wire [N_INST*2-1:0] reconfig_pend_i,
    input wire [N_INST*2-1:0] reconfig_i,
    input wire [N_INST*2-1:0] zero_i,
    input wire bus_valid_i,
    input wire [2:0] bus_chain_i,
    input wire [1:0] bus_sb_i,
    input wire [3:0] bus_idx_i,
    input wire [31:0] bus_data_i
);
  `include "fuj_dpd_defs.vh"

  localparam integer CFR_LAT = (CFR_EN != 0) ? FUJ_LAT_CFR : 0;
  localparam integer NWORD = 13;  // twelve mantissas, then the shift E
  localparam integer EXP_POS = 384;
  localparam integer BANK_W = EXP_POS + 4;
  localparam integer SB_SPAN = 4 * BANK_W;
  localparam integer SETTLE = FUJ_FLIP_SETTLE + CFR_LAT;  // FLIP_PEND covers b0 to b0 + SETTLE - 1
  localparam integer HIST = SETTLE;

  // BANKS UNDER TEST
  wire [N_INST*SB_SPAN-1:0] bank0_all;
  wire [N_INST*SB_SPAN-1:0] bank1_all;
  wire [N_INST*4-1:0] sel_all;
  wire [N_INST*4-1:0] pend_all;

  wire [N_INST*7-1:0] inst_left_all;
  wire [N_INST*2-1:0] inst_pairs_all;

  genvar i;
  generate
    for (i = 0; i < N_INST; i = i + 1) begin : g_inst
      // verilator lint_off PINCONNECTEMPTY
      fuj_coef_bank #(
          .FIFTH_EN(1),
          .CHAIN_ID(i),
          .CFR_LAT (CFR_LAT)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .cb_adv_i(adv_i[i]),
          .cb_even_i(even_i[i]),
          .cb_sw_wr_i(sw_wr_i[i]),
          .cb_sw_sb_i(sw_sb_i[2*i+:2]),
          .cb_sw_bank_i(sw_bank_i[i]),
          .cb_sw_idx_i(sw_idx_i[4*i+:4]),
          .cb_sw_data_i(sw_data_i[32*i+:32]),
          .cb_bus_valid_i(bus_valid_i),
          .cb_bus_chain_i(bus_chain_i),
          .cb_bus_sb_i(bus_sb_i),
          .cb_bus_idx_i(bus_idx_i),
          .cb_bus_data_i(bus_data_i),
          .cb_sw_swap_i(sw_swap_i[4*i+:4]),
          .cb_hw_swap_i(hw_swap_i[4*i+:4]),
          .cb_rollback_i(rollback_i[4*i+:4]),
          .cb_reconfig_pend_i(reconfig_pend_i[2*i+:2]),
          .cb_reconfig_i(reconfig_i[2*i+:2]),
          .cb_zero_i(zero_i[2*i+:2]),
          .cb_rd_sb_i(2'd0),
          .cb_rd_bank_i(1'b0),
          .cb_rd_idx_i(4'd0),
          .cb_rd_data_o(),
          .cb_bank0_o(bank0_all[i*SB_SPAN+:SB_SPAN]),
          .cb_bank1_o(bank1_all[i*SB_SPAN+:SB_SPAN]),
          .cb_sel_o(sel_all[4*i+:4]),
          .cb_flip_pend_o(pend_all[4*i+:4])
      );
      // verilator lint_on PINCONNECTEMPTY

      // ENVIRONMENT
      // Coefficient access: software writes a chain's banks only while its
      // ADAPT_ACTIVE is clear. Where requests meet: the solver writes only for
      // a chain whose adaptation is active, so the two never meet.
      always @(*) begin
        if (sw_wr_i[i]) assume (!adapt_active_i[i]);
        if (bus_valid_i && bus_chain_i == i) assume (adapt_active_i[i]);
      end

      // Settings changes: a reconfiguration is applied only while the pending
      // commit is one, and the pair's words are zeroed in that cycle without
      // the CFR.
      always @(*) begin
        assume ((reconfig_i[2*i+:2] & ~reconfig_pend_i[2*i+:2]) == 2'd0);
      end

      if (CFR_LAT == 0) begin : g_zero_now
        always @(*) begin
          assume (zero_i[2*i+:2] == reconfig_i[2*i+:2]);
        end

        assign inst_left_all[7*i+:7]  = 7'd0;
        assign inst_pairs_all[2*i+:2] = 2'd0;
      end else begin : g_zero_late
        // With the CFR a reconfiguration comes with its boundary beat, and
        // no commit is applied while the last one is still in the CFR. The
        // chain zeroes the words in the cycle in which beat b0 + CFR_LAT
        // enters, and that zero input is taken here as given.
        reg [6:0] inst_left_q;  // beats to enter up to and including b0 + CFR_LAT
        reg [1:0] inst_pairs_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            inst_left_q  <= 7'd0;
            inst_pairs_q <= 2'd0;
          end else if (reconfig_i[2*i+:2] != 2'd0) begin
            inst_left_q  <= CFR_LAT;
            inst_pairs_q <= reconfig_i[2*i+:2];
          end else if (adv_i[i] && inst_left_q != 7'd0) begin
            inst_left_q <= inst_left_q - 7'd1;
          end
        end

        always @(*) begin
          if (reconfig_i[2*i+:2] != 2'd0) assume (adv_i[i] && even_i[i] && inst_left_q == 7'd0);
          assume (zero_i[2*i+:2] == ((adv_i[i] && inst_left_q == 7'd1) ? inst_pairs_q : 2'd0));
        end

        assign inst_left_all[7*i+:7]  = inst_left_q;
        assign inst_pairs_all[2*i+:2] = inst_pairs_q;
      end
    end
  endgenerate

  // RESET
  // Reset is asserted in the first cycle and is free afterwards.
  reg init_q = 1'b1;
  always @(posedge clk) init_q <= 1'b0;

  always @(*) begin
    if (init_q) assume (!rst_n);
  end

  reg run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  wire check = run_q & rst_n;

  // WATCHED WORD
  // One word of one instance, chosen freely and held, stands for every word.
  // The choice is a register without reset or initial value that keeps its
  // value, because read_slang drops the anyconst attribute.
  reg [INST_W-1:0] w_inst;
  reg [1:0] w_sb;
  reg w_bank;
  reg [3:0] w_idx;

  always @(posedge clk) begin
    w_inst <= w_inst;
    w_sb   <= w_sb;
    w_bank <= w_bank;
    w_idx  <= w_idx;
  end

  always @(*) begin
    assume (w_inst < N_INST);
    assume (w_idx < NWORD);
  end

  wire [INST_W+1:0] w_set = {w_inst, w_sb};

  // An AND-OR pick keeps the netlist small, where a variable part-select
  // over the flat banks builds a wide shifter.
  localparam integer N_WORD = N_INST * 4 * NWORD;
  wire [N_WORD*32-1:0] pick0;
  wire [N_WORD*32-1:0] pick1;

  genvar n;
  generate
    for (n = 0; n < N_WORD; n = n + 1) begin : g_pick
      localparam integer SET = n / NWORD;
      localparam integer IDX = n % NWORD;
      wire hit = w_set == SET && w_idx == IDX;
      wire [31:0] full0;
      wire [31:0] full1;
      if (IDX == NWORD - 1) begin : g_exp
        assign full0 = {28'd0, bank0_all[SET*BANK_W+EXP_POS+:4]};
        assign full1 = {28'd0, bank1_all[SET*BANK_W+EXP_POS+:4]};
      end else begin : g_mant
        assign full0 = bank0_all[SET*BANK_W+IDX*32+:32];
        assign full1 = bank1_all[SET*BANK_W+IDX*32+:32];
      end
      wire [31:0] mine0 = {32{hit}} & full0;
      wire [31:0] mine1 = {32{hit}} & full1;
      if (n == 0) begin : g_first
        assign pick0[31:0] = mine0;
        assign pick1[31:0] = mine1;
      end else begin : g_next
        assign pick0[n*32+:32] = pick0[(n-1)*32+:32] | mine0;
        assign pick1[n*32+:32] = pick1[(n-1)*32+:32] | mine1;
      end
    end
  endgenerate

  wire [31:0] word0 = pick0[(N_WORD-1)*32+:32];
  wire [31:0] word1 = pick1[(N_WORD-1)*32+:32];
  wire [31:0] word = w_bank ? word1 : word0;
  wire sel = sel_all[w_set];
  wire pend = pend_all[w_set];
  wire [31:0] view = sel ? word1 : word0;  // what the predistorter reads

  wire adv = adv_i[w_inst];
  wire boundary = adv & even_i[w_inst];
  wire clear = reconfig_i[{w_inst, w_sb[1]}];
  wire hold = reconfig_pend_i[{w_inst, w_sb[1]}];
  wire zero = zero_i[{w_inst, w_sb[1]}];
  wire request = sw_swap_i[w_set] | hw_swap_i[w_set] | rollback_i[w_set];

  // The shift word stores bits 3:0 of what is written.
  wire [31:0] data_mask = (w_idx == NWORD - 1) ? 32'h0000_000f : 32'hffff_ffff;
  wire sw_wr = sw_wr_i[w_inst];
  wire [31:0] sw_data = sw_data_i[w_inst*32+:32] & data_mask;
  wire sw_names = sw_wr && sw_sb_i[w_inst*2+:2] == w_sb && sw_idx_i[w_inst*4+:4] == w_idx &&
      sw_bank_i[w_inst] == w_bank;
  wire own_bus = bus_valid_i && bus_chain_i == w_inst;
  wire foreign_bus = bus_valid_i && bus_chain_i != w_inst;
  wire hw_names = own_bus && bus_sb_i == w_sb && bus_idx_i == w_idx;
  wire open = sel != w_bank && !pend;
  wire hw_lands = hw_names && open;
  wire sw_lands = sw_names && open;

  // FLIP REFERENCE
  // Written from Settings changes: a request in cycle t is applied at the
  // first even beat b0 entered in a cycle after t, and FLIP_PEND is high from
  // t + 1 through the cycle in which b0 + FUJ_FLIP_SETTLE - 1 enters. A
  // reconfiguration cancels a waiting flip and also ends a running FLIP_PEND
  // window. A rollback that meets a waiting flip cancels it and leaves the
  // select.
  // With the CFR in front, the flip window is CFR_LAT beats longer, it runs
  // on through a reconfiguration, and a reconfiguration holds FLIP_PEND
  // through the cycle in which b0 + CFR_LAT enters. A pending
  // reconfiguration of the pair holds FLIP_PEND high and keeps its flips
  // waiting.
  reg waiting_q;
  reg tracking_q;
  reg [6:0] entries_q;  // beats entered after b0
  reg [6:0] clear_left_q;  // beats still to enter before the delayed clear
  reg cancelled_q;  // a rollback cancelled the waiting flip, no request since
  reg cancel_sel_q;
  wire due = waiting_q & boundary & ~hold;
  wire cancel = rollback_i[w_set] & waiting_q & ~due;
  wire ref_pend = waiting_q | (tracking_q & entries_q < SETTLE - 1) | (clear_left_q != 7'd0) | hold;
  wire count = adv && tracking_q && entries_q < SETTLE - 1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q  <= 1'b0;
      tracking_q <= 1'b0;
      entries_q  <= 7'd0;
    end else if (clear) begin
      waiting_q  <= request & ~cancel;
      tracking_q <= CFR_LAT > 0 && tracking_q;
      if (CFR_LAT > 0 && count) entries_q <= entries_q + 7'd1;
    end else if (due) begin
      waiting_q  <= request;
      tracking_q <= 1'b1;
      entries_q  <= 7'd0;
    end else begin
      waiting_q <= (waiting_q | request) & ~cancel;
      if (count) entries_q <= entries_q + 7'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) clear_left_q <= 7'd0;
    else if (clear) clear_left_q <= CFR_LAT;
    else if (adv && clear_left_q != 7'd0) clear_left_q <= clear_left_q - 7'd1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled_q  <= 1'b0;
      cancel_sel_q <= 1'b0;
    end else if (cancel) begin
      cancelled_q  <= 1'b1;
      cancel_sel_q <= sel;
    end else if (request || clear) begin
      cancelled_q <= 1'b0;
    end
  end

  // SELECTS IN FLIGHT
  // The select of a beat is cb_sel_o in the cycle after its entry. The last
  // SETTLE entered beats are the ones the predistorter may still read, so a
  // bank named by any of them, or by the current select, is live. A clear
  // starts the history again, because the correction around a
  // reconfiguration is unspecified.
  reg entered_q;
  reg [HIST-1:0] hist_sel_q;
  reg [HIST-1:0] hist_vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered_q  <= 1'b0;
      hist_sel_q <= {HIST{1'b0}};
      hist_vld_q <= {HIST{1'b0}};
    end else begin
      entered_q <= adv;
      if (clear) begin
        hist_vld_q <= {HIST{1'b0}};
      end else if (entered_q) begin
        hist_sel_q <= {hist_sel_q[HIST-2:0], sel};
        hist_vld_q <= {hist_vld_q[HIST-2:0], 1'b1};
      end
    end
  end

  // The beat entered in the last cycle is not in the history yet.
  wire [HIST-1:0] window_sel = entered_q ? {hist_sel_q[HIST-2:0], sel} : hist_sel_q;
  wire [HIST-1:0] window_vld = entered_q ? {hist_vld_q[HIST-2:0], 1'b1} : hist_vld_q;
  wire live = sel == w_bank || |(window_vld & (w_bank ? window_sel : ~window_sel));
  wire other_in_flight = |(window_vld & (sel ? ~window_sel : window_sel));

`ifdef FUJ_FV_PEND
  // FLIP STATE OF THE BANKS
  // The request and settle registers of the watched sub-band are read by
  // hierarchical name (read_slang only), so that the helper assertions below
  // can tie them to the reference. Without them neither pdr nor k-induction
  // closed the CFR_LAT case, whose settle count runs to SETTLE - 1.
  wire [  N_INST*4-1:0] rtl_req_all;
  wire [N_INST*4*6-1:0] rtl_settle_all;

  genvar s;
  generate
    for (i = 0; i < N_INST; i = i + 1) begin : g_rtl_inst
      for (s = 0; s < 4; s = s + 1) begin : g_rtl_sb
        assign rtl_req_all[4*i+s] = g_inst[i].dut.g_sb[s].g_built.cb_req_q;
        assign rtl_settle_all[6*(4*i+s)+:6] = g_inst[i].dut.g_sb[s].g_built.cb_settle_q;
      end
    end
  endgenerate

  wire rtl_req = rtl_req_all[w_set];
  wire [5:0] rtl_settle = rtl_settle_all[6*w_set+:6];
  wire [6:0] inst_left = inst_left_all[7*w_inst+:7];
  wire inst_pair = inst_pairs_all[2*w_inst+w_sb[1]];

  // Entries of the flip window still to come after this cycle's entry, and
  // the settle count that follows from them and from a delayed clear.
  wire [6:0] track_left = (tracking_q && entries_q < SETTLE - 1) ? SETTLE - 1 - entries_q : 7'd0;
  wire [6:0] ref_settle = (track_left > clear_left_q) ? track_left : clear_left_q;
`endif

  // PREVIOUS CYCLE
  reg [31:0] word0_q;
  reg [31:0] word1_q;
  reg [31:0] view_q;
  reg sel_q;
  reg pend_q;
  reg open_q;
  reg clear_q;
  reg zero_q;
  reg hold_q;
  reg request_q;
  reg due_q;
  reg sw_wr_q;
  reg sw_names_q;
  reg hw_names_q;
  reg own_bus_q;
  reg foreign_bus_q;
  reg hw_lands_q;
  reg sw_lands_q;
  reg [31:0] bus_data_q;
  reg [31:0] sw_data_q;

  always @(posedge clk) begin
    word0_q <= word0;
    word1_q <= word1;
    view_q <= view;
    sel_q <= sel;
    pend_q <= pend;
    open_q <= open;
    clear_q <= clear;
    zero_q <= zero;
    hold_q <= hold;
    request_q <= request;
    due_q <= due;
    sw_wr_q <= sw_wr;
    sw_names_q <= sw_names;
    hw_names_q <= hw_names;
    own_bus_q <= own_bus;
    foreign_bus_q <= foreign_bus;
    hw_lands_q <= hw_lands;
    sw_lands_q <= sw_lands;
    bus_data_q <= bus_data_i & data_mask;
    sw_data_q <= sw_data;
  end

  wire [31:0] word_q = w_bank ? word1_q : word0_q;
  wire flipped = sel != sel_q;

  // Each group has data properties that hold across one cycle and are
  // proved by induction (FUJ_FV_DATA), control properties without
  // coefficient data for abc pdr (FUJ_FV_CTRL), and statements that need
  // both, which are only checked to a bounded depth (FUJ_FV_DIRECT).
  always @(posedge clk) begin
    if (check) begin
`ifdef FUJ_FV_ATOMIC
`ifdef FUJ_FV_DATA
      // The selected set changes only by a flip, and a flip moves the view
      // to the other bank exactly as it stood, so all thirteen words change
      // between the same two beats.
      if (!zero_q && !flipped) assert (view == view_q);
      if (flipped && !zero_q) assert (view == (sel ? word1_q : word0_q));
      // A word changes only while its bank is inactive and no flip of its
      // sub-band is pending.
      if (word != word_q) assert (zero_q || open_q);
`endif
`ifdef FUJ_FV_CTRL
      // While a beat in flight still names the inactive bank, FLIP_PEND is
      // high, so that bank is closed too. With the data property above this
      // gives the direct statement below.
      if (other_in_flight) assert (pend);
      if (flipped) assert (pend_q);
`endif
`ifdef FUJ_FV_DIRECT
      // A bank still read by a beat in flight is never written.
      if (!zero_q && live) assert (word == word_q);
`endif
`endif
`ifdef FUJ_FV_OWNER
      // A solver write for another chain changes no word of this one.
      if (foreign_bus_q && !sw_wr_q && !zero_q) assert (word == word_q);
      // A word changes only by a clear or a write that names it, and a
      // solver write names it only when the chain field is this chain's.
      if (word != word_q) assert (zero_q || sw_names_q || hw_names_q);
`endif
`ifdef FUJ_FV_WRITE
      // A solver write for this chain sets the addressed word of the
      // inactive bank of the addressed sub-band while no flip is pending.
      if (hw_lands_q && !zero_q) assert (word == bus_data_q);
      // Every other word is left alone, and so is every word while a flip
      // of its sub-band is pending.
      if (own_bus_q && !hw_lands_q && !zero_q) assert (word == word_q);
      // A solver write does not move the select by itself. When the select
      // does move is the subject of the FLIP_PEND group.
      if (own_bus_q && !pend_q) assert (!flipped);
      // The software write port follows the same rule.
      if (sw_lands_q && !zero_q) assert (word == sw_data_q);
      // From the access that makes the pending commit a reconfiguration of
      // the pair, no write of the pair lands.
      if (hold_q && !zero_q) assert (word == word_q);
`endif
`ifdef FUJ_FV_CLEAR
      // A reconfiguration clears both banks of the pair, in the cycle given
      // by the zero input, whatever else arrives in that cycle.
      if (zero_q) assert (word == 32'd0);
      // The select keeps its value and a waiting flip is cancelled.
      if (clear_q) assert (!flipped);
      if (clear_q && !request_q && !hold && CFR_LAT == 0) assert (!pend);
`endif
`ifdef FUJ_FV_PEND
      // FLIP_PEND and the flip itself follow the reference exactly.
      assert (pend == ref_pend);
      assert (flipped == due_q);
      // Nothing can be written into a pair in the cycle of its clear.
      if (zero) assert (pend);
      // A flip cancelled by a rollback never reaches the select.
      if (cancelled_q) assert (sel == cancel_sel_q);
      // Helper invariants: the bank's request and settle registers match the
      // reference, a cancelled flip is no longer waiting, and the delayed
      // clear of the pair is the one the environment counts down.
      assert (clear_left_q <= CFR_LAT);
      assert (rtl_req == waiting_q);
      assert ({1'b0, rtl_settle} == ref_settle);
      if (cancelled_q) assert (!waiting_q);
      assert (clear_left_q == (inst_pair ? inst_left : 7'd0));
`endif
    end
  end
endmodule
