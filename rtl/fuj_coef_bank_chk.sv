// Write, flip and clear rules of one chain's coefficient banks.
module fuj_coef_bank_chk #(
    parameter int FIFTH_EN = 1,
    parameter int CHAIN_ID = 0,
    parameter int CFR_LAT  = 0
) (
    input logic clk,
    input logic rst_n,
    input logic cb_adv_i,
    input logic cb_even_i,
    input logic cb_sw_wr_i,
    input logic [1:0] cb_sw_sb_i,
    input logic cb_sw_bank_i,
    input logic [3:0] cb_sw_idx_i,
    input logic [31:0] cb_sw_data_i,
    input logic cb_bus_valid_i,
    input logic [2:0] cb_bus_chain_i,
    input logic [1:0] cb_bus_sb_i,
    input logic [3:0] cb_bus_idx_i,
    input logic [31:0] cb_bus_data_i,
    // The fifth-order requests are not checked when FIFTH_EN is 0.
    // verilator lint_off UNUSEDSIGNAL
    input logic [3:0] cb_sw_swap_i,
    input logic [3:0] cb_hw_swap_i,
    input logic [3:0] cb_rollback_i,
    input logic [1:0] cb_reconfig_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [4*388-1:0] cb_bank0_o,
    input logic [4*388-1:0] cb_bank1_o,
    input logic [3:0] cb_sel_o,
    input logic [3:0] cb_flip_pend_o
);
  localparam int NSB = 4;
  localparam int NCOEF = 12;
  localparam int COEF_W = 32;
  localparam int EXP_W = 4;
  localparam int NWORD = NCOEF + 1;  // word 12 is the shift E
  localparam int BANK_W = NCOEF * COEF_W + EXP_W;
  localparam int SETTLE = 17 + CFR_LAT;  // FLIP_PEND covers the flip beat and 16 + CFR_LAT more
  localparam int CLEAR_HOLD = CFR_LAT;  // entries held after a clear
  localparam int SB_BUILT = (FIFTH_EN != 0) ? 4 : 2;

  logic out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  wire boundary = cb_adv_i & cb_even_i;

  // The bind does not connect the pending reconfiguration, so it is read
  // from the bound bank by upward name.
  wire [1:0] reconfig_pend = fuj_coef_bank.cb_reconfig_pend_i;

  // A reconfiguration is applied only while it is pending, and with the CFR
  // in front only after the last one has been cleared.
  a_clear_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (cb_reconfig_i & ~reconfig_pend) == 2'b00)
  else $error("reconfiguration applied without its pending hold");

  if (CFR_LAT > 0) begin : g_one_clear
    int clear_left_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) clear_left_q <= 0;
      else if (cb_reconfig_i != 2'b00) clear_left_q <= CFR_LAT;
      else if (cb_adv_i && clear_left_q > 0) clear_left_q <= clear_left_q - 1;
    end

    a_one_clear_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        cb_reconfig_i != 2'b00 |-> clear_left_q == 0)
    else $error("reconfiguration applied while an earlier one is still in the CFR");
  end
  wire own_write = cb_bus_valid_i && cb_bus_chain_i == 3'(CHAIN_ID);

  // OWNER ONLY
  // A solver write for another chain leaves every word of this one alone.
  logic foreign_only_prev;
  logic [4*BANK_W-1:0] bank0_all_prev;
  logic [4*BANK_W-1:0] bank1_all_prev;

  always_ff @(posedge clk) begin
    foreign_only_prev <= cb_bus_valid_i && !own_write && !cb_sw_wr_i && cb_reconfig_i == '0;
    bank0_all_prev <= cb_bank0_o;
    bank1_all_prev <= cb_bank1_o;
  end

  a_owner_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_of_reset_q && foreign_only_prev |->
      cb_bank0_o == bank0_all_prev && cb_bank1_o == bank1_all_prev)
  else $error("solver write for another chain changed this chain's coefficients");

  // In Verilator 5.052, $past returns wrong values for nets declared inside a
  // generate loop, so the loops below keep their own previous-cycle copies.
  for (genvar sb = 0; sb < SB_BUILT; sb++) begin : g_sb
    wire clear = cb_reconfig_i[sb/2];
    wire hold = reconfig_pend[sb/2];
    wire request = cb_sw_swap_i[sb] | cb_hw_swap_i[sb] | cb_rollback_i[sb];
    wire [BANK_W-1:0] bank0 = cb_bank0_o[sb*BANK_W+:BANK_W];
    wire [BANK_W-1:0] bank1 = cb_bank1_o[sb*BANK_W+:BANK_W];
    wire [BANK_W-1:0] active = cb_sel_o[sb] ? bank1 : bank0;
    wire [BANK_W-1:0] inactive = cb_sel_o[sb] ? bank0 : bank1;

    // Expected flip state, written from the request and boundary rules.
    // The hold of a flip runs on through later requests, and with the CFR in
    // front also through a clear, which holds the pair for CLEAR_HOLD entries.
    // A rollback that meets a waiting flip cancels it. A pending
    // reconfiguration holds FLIP_PEND high and keeps waiting flips back.
    localparam bit KEEP_HOLD = CFR_LAT > 0;
    logic waiting_q;  // a request not yet applied
    logic tracking_q;  // counting entries after the last flip
    int   entries_q;
    logic clearing_q;  // counting entries after the last clear
    int   clear_entries_q;
    logic cancelled_q;  // a rollback cancelled the waiting flip, no request since
    logic cancel_sel_q;
    wire  due = waiting_q & boundary & ~hold;
    wire  cancel = cb_rollback_i[sb] & waiting_q & ~due;
    wire  clear_hold = clearing_q && clear_entries_q < CLEAR_HOLD;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q <= 1'b0;
        tracking_q <= 1'b0;
        entries_q <= 0;
        clearing_q <= 1'b0;
        clear_entries_q <= 0;
        cancelled_q <= 1'b0;
        cancel_sel_q <= 1'b0;
      end else begin
        if (clear) begin
          waiting_q  <= request && !cancel;
          tracking_q <= KEEP_HOLD && tracking_q;
          if (KEEP_HOLD && cb_adv_i && tracking_q) entries_q <= entries_q + 1;
        end else if (due) begin
          waiting_q  <= request;
          tracking_q <= 1'b1;
          entries_q  <= 0;
        end else begin
          waiting_q <= (waiting_q | request) && !cancel;
          if (cb_adv_i && tracking_q) entries_q <= entries_q + 1;
        end

        if (clear) begin
          clearing_q <= KEEP_HOLD;
          clear_entries_q <= 0;
        end else if (cb_adv_i && clearing_q) begin
          clear_entries_q <= clear_entries_q + 1;
        end

        if (cancel) begin
          cancelled_q  <= 1'b1;
          cancel_sel_q <= cb_sel_o[sb];
        end else if (request || clear) begin
          cancelled_q <= 1'b0;
        end
      end
    end

    // Words of a cleared pair are zeroed CFR_LAT entries after the clear.
    wire zero;

    if (CFR_LAT > 0) begin : g_zero_late
      logic [CFR_LAT-1:0] zero_pipe_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) zero_pipe_q <= '0;
        else if (cb_adv_i) zero_pipe_q <= {zero_pipe_q[CFR_LAT-2:0], clear};
      end

      assign zero = cb_adv_i & zero_pipe_q[CFR_LAT-1];
    end else begin : g_zero_now
      assign zero = clear;
    end

    a_closed_at_clear :
    assert property (@(posedge clk) disable iff (!rst_n) zero |-> cb_flip_pend_o[sb])
    else $error("a bank write could meet the clear of its pair");

    logic zero_prev;
    logic due_prev;
    logic sel_prev;
    logic pend_prev;
    logic [BANK_W-1:0] bank0_prev;
    logic [BANK_W-1:0] bank1_prev;

    always_ff @(posedge clk) begin
      zero_prev  <= zero;
      due_prev   <= due;
      sel_prev   <= cb_sel_o[sb];
      pend_prev  <= cb_flip_pend_o[sb];
      bank0_prev <= bank0;
      bank1_prev <= bank1;
    end

    wire [BANK_W-1:0] active_prev = sel_prev ? bank1_prev : bank0_prev;
    wire [BANK_W-1:0] inactive_prev = sel_prev ? bank0_prev : bank1_prev;
    wire flipped = cb_sel_o[sb] != sel_prev;

    // FLIP TIMING
    a_flip_when_due :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && due_prev |-> flipped)
    else $error("flip not applied at the first even beat after the request");

    a_flip_only_when_due :
    assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && flipped |-> due_prev)
    else $error("select changed without a due flip");

    a_pend_while_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) waiting_q |-> cb_flip_pend_o[sb])
    else $error("FLIP_PEND low with a flip waiting");

    a_pend_settle :
    assert property (@(posedge clk) disable iff (!rst_n)
        tracking_q && !waiting_q |->
        cb_flip_pend_o[sb] == (entries_q < SETTLE - 1 || clear_hold || hold))
    else $error("FLIP_PEND does not end after the entry of beat b0 + 16 + CFR_LAT");

    a_pend_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !tracking_q && !waiting_q |-> cb_flip_pend_o[sb] == (clear_hold || hold));

    a_pend_while_reconfig :
    assert property (@(posedge clk) disable iff (!rst_n) hold |-> cb_flip_pend_o[sb])
    else $error("FLIP_PEND low while a reconfiguration of the pair is pending");

    // ATOMIC SWITCH
    // The set the predistorter reads changes only by a flip, which moves to
    // the whole inactive set at once, or by a clear.
    a_active_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset_q && !zero_prev && !flipped |-> active == active_prev)
    else $error("active coefficients changed without a flip");

    a_flip_takes_whole_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset_q && flipped && !zero_prev |-> active == inactive_prev && inactive == active_prev)
    else $error("flip changed the coefficient sets");

    a_pending_banks_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_of_reset_q && pend_prev && !zero_prev |-> bank0 == bank0_prev && bank1 == bank1_prev)
    else $error("a bank was written while a flip was pending");

    // ROLLBACK MEETS A WAITING FLIP
    a_rollback_cancels :
    assert property (@(posedge clk) disable iff (!rst_n)
        cancelled_q |-> cb_sel_o[sb] == cancel_sel_q)
    else $error("a flip cancelled by a rollback still reached the select");

    // CLEAR
    // With the CFR in front FLIP_PEND stays high after a clear, and the
    // cancel is covered by the flip timing and settle checks above.
    if (CFR_LAT == 0) begin : g_clear_cancel
      logic clear_prev;
      logic request_prev;

      always_ff @(posedge clk) begin
        clear_prev   <= clear;
        request_prev <= request;
      end

      a_clear_cancels_flip :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_of_reset_q && clear_prev |-> !cb_flip_pend_o[sb] || request_prev || hold)
      else $error("reconfiguration left a flip behind");
    end

    // WRITE SCOPE
    // A word changes only when a write named it and its bank was inactive,
    // or by a clear. No write can meet a clear, because FLIP_PEND is high
    // from the pending reconfiguration through the clear.
    for (genvar idx = 0; idx < NWORD; idx++) begin : g_word
      // The shift word keeps bits 3:0 of what is written.
      localparam int W = (idx == NCOEF) ? EXP_W : COEF_W;
      for (genvar bank = 0; bank < 2; bank++) begin : g_bank
        wire [W-1:0] word = bank ? bank1[idx*COEF_W+:W] : bank0[idx*COEF_W+:W];
        wire inactive_bank = cb_sel_o[sb] != bank;
        wire sw_names = cb_sw_wr_i && cb_sw_sb_i == sb && cb_sw_idx_i == idx && cb_sw_bank_i == bank;
        wire hw_names = own_write && cb_bus_sb_i == sb && cb_bus_idx_i == idx;
        wire open = inactive_bank && !cb_flip_pend_o[sb];

        logic [W-1:0] word_prev;
        logic allowed_prev;
        logic cleared_prev;
        logic hw_lands_prev;
        logic sw_lands_prev;
        logic [W-1:0] hw_data_prev;
        logic [W-1:0] sw_data_prev;

        always_ff @(posedge clk) begin
          word_prev <= word;
          allowed_prev <= zero || (open && (sw_names || hw_names));
          cleared_prev <= zero;
          hw_lands_prev <= open && hw_names && !zero;
          sw_lands_prev <= open && sw_names && !hw_names && !zero;
          hw_data_prev <= cb_bus_data_i[W-1:0];
          sw_data_prev <= cb_sw_data_i[W-1:0];
        end

        a_write_scope :
        assert property (@(posedge clk) disable iff (!rst_n)
            out_of_reset_q && word != word_prev |-> allowed_prev)
        else $error("coefficient changed without a write to its inactive bank");

        a_clear_word :
        assert property (@(posedge clk) disable iff (!rst_n)
            out_of_reset_q && cleared_prev |-> word == '0)
        else $error("reconfiguration left a coefficient behind");

        a_hw_write_lands :
        assert property (@(posedge clk) disable iff (!rst_n)
            out_of_reset_q && hw_lands_prev |-> word == hw_data_prev)
        else $error("hardware write to the inactive bank lost");

        a_sw_write_lands :
        assert property (@(posedge clk) disable iff (!rst_n)
            out_of_reset_q && sw_lands_prev |-> word == sw_data_prev)
        else $error("software write to the inactive bank lost");
      end
    end
  end

  // ABSENT SUB-BANDS
  for (genvar sb = SB_BUILT; sb < NSB; sb++) begin : g_absent
    a_absent_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        cb_bank0_o[sb*BANK_W+:BANK_W] == '0 && cb_bank1_o[sb*BANK_W+:BANK_W] == '0 &&
        !cb_sel_o[sb] && !cb_flip_pend_o[sb]);
  end
endmodule
