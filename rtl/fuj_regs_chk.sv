// APB4 handshake and register invariants of the register file.
module fuj_regs_chk #(
    parameter int N_CHAIN  = 8,
    parameter int FIFTH_EN = 1
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic [N_CHAIN-1:0] rg_commit_pend_o,
    input logic [N_CHAIN-1:0] rg_commit_done_i,
    input logic [N_CHAIN-1:0] rg_coef_wr_o,
    input logic [1:0] rg_coef_sb_o,
    input logic rg_coef_bank_o,
    input logic [3:0] rg_coef_idx_o,
    input logic [N_CHAIN*4-1:0] rg_swap_o,
    input logic [N_CHAIN*4-1:0] rg_flip_pend_i,
    input logic [N_CHAIN*4-1:0] rg_bank_sel_i,
    input logic [N_CHAIN-1:0] rg_adapt_active_i,
    input logic [N_CHAIN*4-1:0] rg_sw_touch_o,
    input logic [N_CHAIN-1:0] rg_irq_o,
    input logic [N_CHAIN-1:0] rg_quar_release_o,
    input logic rg_frame_commit_pend_o,
    input logic rg_frame_commit_done_i
);
  localparam int NSB = 4;
  localparam logic [NSB-1:0] SB_MASK = (FIFTH_EN != 0) ? 4'hf : 4'h3;

  // OWN VIEW OF THE HANDSHAKE
  // The block answers from the first edge after reset release, and a read in its third
  // access cycle.
  logic out_of_reset_q;
  int   read_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  // A reset held from time zero has no falling edge, so the flops are only
  // known from the first edge inside it. The in-reset checks start one edge in.
  // verilator lint_off PROCASSINIT
  // Known at time zero on purpose, because the reset itself may not be.
  logic reset_edge_seen_q = 1'b0;
  // verilator lint_on PROCASSINIT

  always_ff @(posedge clk) reset_edge_seen_q <= !rst_n;

  wire access = psel && penable;
  wire done_ok = access && pready && !pslverr;
  wire read_access = access && !pwrite && out_of_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_cycles_q <= 0;
    else if (!read_access || pready) read_cycles_q <= 0;
    else read_cycles_q <= read_cycles_q + 1;
  end

  // MASTER SIDE
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // SLAVE HANDSHAKE
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen_q |-> !pready && !pslverr);

  a_no_irq_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen_q |-> rg_irq_o == '0);

  a_ready_only_in_access :
  assert property (@(posedge clk) pready |-> access && out_of_reset_q);

  a_error_only_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  a_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && out_of_reset_q |-> pready);

  a_read_two_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_access |-> pready == (read_cycles_q == 2));

  // The coefficient address is the read address for the chain's banks.
  a_coef_address_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pwrite && !pready && out_of_reset_q |=> $stable(
      {rg_coef_sb_o, rg_coef_bank_o, rg_coef_idx_o}
  ));

  // SOFTWARE REQUESTS TO THE CHAINS
  a_coef_write_one_chain :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rg_coef_wr_o));

  // Words 0 to 11 are mantissas and word 12 is COEF_EXP.
  a_coef_write_word :
  assert property (@(posedge clk) disable iff (!rst_n) rg_coef_wr_o != '0 |-> rg_coef_idx_o <= 4'd12);

  a_frame_commit_set :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      rg_frame_commit_pend_o
  ) |-> $past(
      done_ok && pwrite
  ));

  a_frame_commit_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      rg_frame_commit_pend_o
  ) |-> $past(
      rg_frame_commit_done_i
  ));

  for (genvar c = 0; c < N_CHAIN; c++) begin : g_chain
    wire [NSB-1:0] flip_pend = rg_flip_pend_i[NSB*c+:NSB] & SB_MASK;
    wire [NSB-1:0] bank_sel = rg_bank_sel_i[NSB*c+:NSB];
    wire [NSB-1:0] swap = rg_swap_o[NSB*c+:NSB];
    wire [NSB-1:0] touch = rg_sw_touch_o[NSB*c+:NSB];
    wire bank_free = !rg_adapt_active_i[c] && (flip_pend == '0);

    a_coef_write_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        rg_coef_wr_o[c] |-> done_ok && pwrite && bank_free && (pstrb == 4'hf)
        && (rg_coef_bank_o != bank_sel[rg_coef_sb_o]) && SB_MASK[rg_coef_sb_o]);

    a_swap_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        swap != '0 |-> done_ok && pwrite && bank_free && ((swap & ~SB_MASK) == '0));

    a_touch_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        touch == (swap | (rg_coef_wr_o[c] ? (4'b0001 << rg_coef_sb_o) : 4'b0000)));

    a_release_accepted :
    assert property (@(posedge clk) disable iff (!rst_n)
        rg_quar_release_o[c] |-> done_ok && pwrite);

    a_commit_set :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        rg_commit_pend_o[c]
    ) |-> $past(
        done_ok && pwrite
    ));

    a_commit_clear :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        rg_commit_pend_o[c]
    ) |-> $past(
        rg_commit_done_i[c]
    ));

    // A chain applies a commit only while it is pending, so a commit that
    // waits for the previous set keeps COMMIT_PEND high until it lands.
    a_commit_done_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        rg_commit_done_i[c] |-> rg_commit_pend_o[c]);

    // At most one request reaches the chains per access.
    a_single_request :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        {rg_coef_wr_o[c], swap != '0, rg_quar_release_o[c]}
    ) <= 1);
  end

endmodule
