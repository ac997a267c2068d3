// Active and shadow coefficient banks of one chain with their select bits.
module fuj_coef_bank #(
    parameter integer FIFTH_EN = 1,
    parameter integer CHAIN_ID = 0,
    parameter integer CFR_LAT  = 0   // beats between the chain input and the CFR output
) (
    clk,
    rst_n,
    cb_adv_i,
    cb_even_i,
    cb_sw_wr_i,
    cb_sw_sb_i,
    cb_sw_bank_i,
    cb_sw_idx_i,
    cb_sw_data_i,
    cb_bus_valid_i,
    cb_bus_chain_i,
    cb_bus_sb_i,
    cb_bus_idx_i,
    cb_bus_data_i,
    cb_sw_swap_i,
    cb_hw_swap_i,
    cb_rollback_i,
    cb_reconfig_pend_i,
    cb_reconfig_i,
    cb_zero_i,
    cb_rd_sb_i,
    cb_rd_bank_i,
    cb_rd_idx_i,
    cb_rd_data_o,
    cb_bank0_o,
    cb_bank1_o,
    cb_sel_o,
    cb_flip_pend_o
);
  `include "fuj_dpd_defs.vh"

  localparam integer SB_BUILT = (FIFTH_EN != 0) ? FUJ_NSB : FUJ_NSB / FUJ_NPAIR;
  localparam integer IDX_W = 4;
  localparam integer SB_W = 2;
  localparam integer CHAIN_W = 3;
  localparam [CHAIN_W-1:0] OWN_CHAIN = CHAIN_ID[CHAIN_W-1:0];
  localparam integer SETTLE_W = 6;
  localparam integer SETTLE_LAST = FUJ_FLIP_SETTLE + CFR_LAT - 1;
  localparam [SETTLE_W-1:0] SETTLE_LOAD = SETTLE_LAST[SETTLE_W-1:0];
  localparam [SETTLE_W-1:0] CLEAR_LOAD = CFR_LAT[SETTLE_W-1:0];
  localparam [IDX_W-1:0] IDX_EXP = FUJ_NCOEF[IDX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire cb_adv_i;  // a beat enters this cycle
  input wire cb_even_i;  // that beat has an even index

  // software write, bank named by the access
  input wire cb_sw_wr_i;
  input wire [SB_W-1:0] cb_sw_sb_i;
  input wire cb_sw_bank_i;
  input wire [IDX_W-1:0] cb_sw_idx_i;
  input wire [FUJ_COEF_W-1:0] cb_sw_data_i;

  // solver write bus, shared by all chains
  input wire cb_bus_valid_i;
  input wire [CHAIN_W-1:0] cb_bus_chain_i;
  input wire [SB_W-1:0] cb_bus_sb_i;
  input wire [IDX_W-1:0] cb_bus_idx_i;
  input wire [FUJ_COEF_W-1:0] cb_bus_data_i;

  // flip requests and pair clears
  // The fifth-order bits have no logic behind them when FIFTH_EN is 0.
  // verilator lint_off UNUSEDSIGNAL
  input wire [FUJ_NSB-1:0] cb_sw_swap_i;
  input wire [FUJ_NSB-1:0] cb_hw_swap_i;
  input wire [FUJ_NSB-1:0] cb_rollback_i;
  input wire [FUJ_NPAIR-1:0] cb_reconfig_pend_i;  // the pending commit reconfigures the pair
  input wire [FUJ_NPAIR-1:0] cb_reconfig_i;  // that commit is applied this cycle
  input wire [FUJ_NPAIR-1:0] cb_zero_i;  // zero the pair's words, at the entry of b0 + CFR_LAT
  // verilator lint_on UNUSEDSIGNAL

  // register file read port
  input wire [SB_W-1:0] cb_rd_sb_i;
  input wire cb_rd_bank_i;
  input wire [IDX_W-1:0] cb_rd_idx_i;
  output reg [FUJ_COEF_W-1:0] cb_rd_data_o;

  output wire [FUJ_NSB*FUJ_BANK_W-1:0] cb_bank0_o;
  output wire [FUJ_NSB*FUJ_BANK_W-1:0] cb_bank1_o;
  output wire [FUJ_NSB-1:0] cb_sel_o;  // select of the last entered beat
  output wire [FUJ_NSB-1:0] cb_flip_pend_o;

  wire cb_boundary = cb_adv_i & cb_even_i;

  // OWNER DECODE
  wire cb_hw_wr = cb_bus_valid_i & (cb_bus_chain_i == OWN_CHAIN);

  genvar sb;
  genvar idx;
  generate
    for (sb = 0; sb < FUJ_NSB; sb = sb + 1) begin : g_sb
      if (sb < SB_BUILT) begin : g_built
        reg cb_sel_q;
        reg cb_req_q;
        reg [SETTLE_W-1:0] cb_settle_q;

        wire cb_clear = cb_reconfig_i[sb/2];
        wire cb_hold = cb_reconfig_pend_i[sb/2];
        wire cb_zero_pair = cb_zero_i[sb/2];
        wire cb_flip_req = cb_sw_swap_i[sb] | cb_hw_swap_i[sb] | cb_rollback_i[sb];
        wire cb_apply = cb_boundary & cb_req_q & ~cb_hold;
        wire cb_settling = cb_settle_q != {SETTLE_W{1'b0}};

        // A rollback that meets a flip still waiting for its boundary cancels
        // it, so a provisional set never goes on air behind a quarantine.
        wire cb_cancel = cb_rollback_i[sb] & cb_req_q & ~cb_apply;

        // Writes stay closed through the delayed clear, and an earlier flip
        // keeps its own longer hold.
        wire [SETTLE_W-1:0] cb_settle_dec = (cb_adv_i && cb_settling) ? cb_settle_q - 1'b1 :
            cb_settle_q;
        wire [SETTLE_W-1:0] cb_clear_settle = (cb_settle_dec > CLEAR_LOAD) ? cb_settle_dec :
            CLEAR_LOAD;

        // A pending reconfiguration closes the pair at once and holds its
        // flips back, so nothing written or flipped from then on can reach
        // the predistorter before the clear.
        wire cb_pend = cb_req_q | cb_settling | cb_hold;

        // SELECT AND FLIP
        // A request is taken in the cycle after it arrives, so a flip never
        // applies to the beat entering in the request cycle.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cb_sel_q <= 1'b0;
            cb_req_q <= 1'b0;
            cb_settle_q <= {SETTLE_W{1'b0}};
          end else begin
            cb_sel_q <= cb_sel_q ^ cb_apply;
            cb_req_q <= ~cb_cancel & ((cb_req_q & ~cb_apply & ~cb_clear) | cb_flip_req);
            if (cb_clear) cb_settle_q <= (CFR_LAT > 0) ? cb_clear_settle : {SETTLE_W{1'b0}};
            else if (cb_apply) cb_settle_q <= SETTLE_LOAD;
            else cb_settle_q <= cb_settle_dec;
          end
        end

        // WORD WRITES
        // Writes are taken only into the inactive bank and never while a flip
        // or a reconfiguration is pending, so beats still in flight keep the
        // set they started with.
        for (idx = 0; idx < FUJ_NCOEF; idx = idx + 1) begin : g_word
          wire cb_open = ~cb_pend;
          wire cb_sw_hit = cb_sw_wr_i & cb_open & (cb_sw_sb_i == sb) & (cb_sw_idx_i == idx);
          wire cb_hw_hit = cb_hw_wr & cb_open & (cb_bus_sb_i == sb) & (cb_bus_idx_i == idx);
          wire cb_wr0 = cb_sel_q & (cb_hw_hit | (cb_sw_hit & ~cb_sw_bank_i));
          wire cb_wr1 = ~cb_sel_q & (cb_hw_hit | (cb_sw_hit & cb_sw_bank_i));
          wire [FUJ_COEF_W-1:0] cb_wdata = cb_hw_hit ? cb_bus_data_i : cb_sw_data_i;

          reg [FUJ_COEF_W-1:0] cb_word0_q;
          reg [FUJ_COEF_W-1:0] cb_word1_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              cb_word0_q <= {FUJ_COEF_W{1'b0}};
              cb_word1_q <= {FUJ_COEF_W{1'b0}};
            end else begin
              if (cb_zero_pair) cb_word0_q <= {FUJ_COEF_W{1'b0}};
              else if (cb_wr0) cb_word0_q <= cb_wdata;
              if (cb_zero_pair) cb_word1_q <= {FUJ_COEF_W{1'b0}};
              else if (cb_wr1) cb_word1_q <= cb_wdata;
            end
          end

          assign cb_bank0_o[sb*FUJ_BANK_W+idx*FUJ_COEF_W+:FUJ_COEF_W] = cb_word0_q;
          assign cb_bank1_o[sb*FUJ_BANK_W+idx*FUJ_COEF_W+:FUJ_COEF_W] = cb_word1_q;
        end

        // SHIFT WORD
        // Word 12 follows the same rules as the mantissas.
        wire cb_exp_sw = cb_sw_wr_i & ~cb_pend & (cb_sw_sb_i == sb) & (cb_sw_idx_i == IDX_EXP);
        wire cb_exp_hw = cb_hw_wr & ~cb_pend & (cb_bus_sb_i == sb) & (cb_bus_idx_i == IDX_EXP);
        wire cb_exp_wr0 = cb_sel_q & (cb_exp_hw | (cb_exp_sw & ~cb_sw_bank_i));
        wire cb_exp_wr1 = ~cb_sel_q & (cb_exp_hw | (cb_exp_sw & cb_sw_bank_i));
        wire [FUJ_EXP_W-1:0] cb_exp_wdata = cb_exp_hw ? cb_bus_data_i[FUJ_EXP_W-1:0] :
            cb_sw_data_i[FUJ_EXP_W-1:0];

        reg [FUJ_EXP_W-1:0] cb_exp0_q;
        reg [FUJ_EXP_W-1:0] cb_exp1_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            cb_exp0_q <= {FUJ_EXP_W{1'b0}};
            cb_exp1_q <= {FUJ_EXP_W{1'b0}};
          end else begin
            if (cb_zero_pair) cb_exp0_q <= {FUJ_EXP_W{1'b0}};
            else if (cb_exp_wr0) cb_exp0_q <= cb_exp_wdata;
            if (cb_zero_pair) cb_exp1_q <= {FUJ_EXP_W{1'b0}};
            else if (cb_exp_wr1) cb_exp1_q <= cb_exp_wdata;
          end
        end

        assign cb_bank0_o[sb*FUJ_BANK_W+FUJ_BANK_EXP+:FUJ_EXP_W] = cb_exp0_q;
        assign cb_bank1_o[sb*FUJ_BANK_W+FUJ_BANK_EXP+:FUJ_EXP_W] = cb_exp1_q;

        assign cb_sel_o[sb] = cb_sel_q;
        assign cb_flip_pend_o[sb] = cb_pend;
      end else begin : g_absent
        assign cb_bank0_o[sb*FUJ_BANK_W+:FUJ_BANK_W] = {FUJ_BANK_W{1'b0}};
        assign cb_bank1_o[sb*FUJ_BANK_W+:FUJ_BANK_W] = {FUJ_BANK_W{1'b0}};
        assign cb_sel_o[sb] = 1'b0;
        assign cb_flip_pend_o[sb] = 1'b0;
      end
    end
  endgenerate

  // READ PORT
  wire [FUJ_NSB*FUJ_BANK_W-1:0] cb_rd_banks = cb_rd_bank_i ? cb_bank1_o : cb_bank0_o;
  wire [FUJ_BANK_W-1:0] cb_rd_set = cb_rd_banks[cb_rd_sb_i*FUJ_BANK_W+:FUJ_BANK_W];

  always @(*) begin
    if (cb_rd_idx_i < IDX_EXP) begin
      cb_rd_data_o = cb_rd_set[cb_rd_idx_i*FUJ_COEF_W+:FUJ_COEF_W];
    end else if (cb_rd_idx_i == IDX_EXP) begin
      cb_rd_data_o = {{(FUJ_COEF_W - FUJ_EXP_W) {1'b0}}, cb_rd_set[FUJ_BANK_EXP+:FUJ_EXP_W]};
    end else begin
      cb_rd_data_o = {FUJ_COEF_W{1'b0}};
    end
  end
endmodule
