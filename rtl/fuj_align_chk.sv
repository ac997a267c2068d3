// Bound checker of the alignment unit: phase handshake, replay requests, sample stream and stored delays.
module fuj_align_chk #(
    parameter int N_CHAIN = 8,
    parameter int START_LIMIT = 65536  // cycles a start may wait for done
) (
    input logic clk,
    input logic rst_n,
    input logic slot_clear,
    input logic al_start,
    input logic al_done,
    input logic [3:0] al_outcome,
    input logic al_rp_start,
    input logic rp_valid,
    input logic rp_ready,
    input logic [95:0] rp_phi,
    input logic [31:0] rp_err,
    input logic rp_last,
    input logic rp_done,
    input logic al_drain_go,
    input logic pk_mul_load,
    input logic mu_valid,
    input logic [2:0] al_state_q,
    input logic [N_CHAIN*2-1:0] al_reconfig_i,
    input logic al_live_i,
    input logic [N_CHAIN*4*16-1:0] al_delay_o
);

  localparam logic [3:0] OUT_UPDATE = 4'd0;
  localparam logic [3:0] OUT_ALIGN_FAIL = 4'd9;
  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam int RESULT_GAP = 2;  // cycles the peak tracker needs between lag results

  // PHASE TRACKING
  logic busy_q;  // a start waits for its done
  int   wait_q;
  logic replay_q;  // a replay was requested and has not reported done
  int   since_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      wait_q <= 0;
      replay_q <= 1'b0;
      since_result_q <= RESULT_GAP;
    end else if (slot_clear) begin
      busy_q <= 1'b0;
      wait_q <= 0;
      replay_q <= 1'b0;
      since_result_q <= RESULT_GAP;
    end else begin
      if (al_start) begin
        busy_q <= 1'b1;
        wait_q <= 0;
      end else if (al_done) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        wait_q <= wait_q + 1;
      end
      if (al_rp_start) replay_q <= 1'b1;
      else if (rp_done) replay_q <= 1'b0;
      if (mu_valid) since_result_q <= 1;
      else if (since_result_q < RESULT_GAP) since_result_q <= since_result_q + 1;
    end
  end

  a_start_answered :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> wait_q < START_LIMIT)
  else $error("align: no done or slot_clear within %0d cycles of start", START_LIMIT);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) al_done |-> busy_q && !al_start)
  else $error("align: done without a start");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) al_done |=> !al_done)
  else $error("align: done longer than one cycle");

  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    al_done |-> al_outcome == OUT_UPDATE || al_outcome == OUT_ALIGN_FAIL)
  else $error("align: outcome %0d", al_outcome);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !busy_q |-> al_state_q == ST_IDLE || al_start)
  else $error("align: search running without a start");

  // REPLAY REQUESTS
  a_one_replay :
  assert property (@(posedge clk) disable iff (!rst_n) al_rp_start |-> !replay_q)
  else $error("align: replay requested while one runs");

  a_replay_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) al_rp_start |=> !al_rp_start)
  else $error("align: replay request longer than one cycle");

  a_replay_in_search :
  assert property (@(posedge clk) disable iff (!rst_n) al_rp_start |-> busy_q)
  else $error("align: replay requested outside a search");

  // SAMPLE STREAM
  logic waiting_q;
  logic [95:0] phi_q;
  logic [31:0] err_q;
  logic last_q;

  always_ff @(posedge clk) begin
    waiting_q <= rp_valid & ~rp_ready & ~slot_clear;
    phi_q <= rp_phi;
    err_q <= rp_err;
    last_q <= rp_last;
  end

  a_sample_hold :
  assert property (@(posedge clk) disable iff (!rst_n || slot_clear)
    waiting_q |-> rp_valid && rp_phi == phi_q && rp_err == err_q && rp_last == last_q)
  else $error("align: replay sample changed or withdrawn while waiting for ready");

  a_no_take_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rp_ready)
  else $error("align: replay sample ready during reset");

  a_take_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) rp_valid && rp_ready |-> replay_q)
  else $error("align: sample taken outside a replay");

  a_ready_not_draining :
  assert property (@(posedge clk) disable iff (!rst_n) al_drain_go |-> !rp_ready)
  else $error("align: sample taken while the lanes drain");

  a_ready_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rp_valid && rp_ready |=> !rp_ready)
  else $error("align: samples taken in consecutive cycles");

  // SHARED MULTIPLIER
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(al_drain_go && pk_mul_load))
  else $error("align: drain and energy product load the multiplier together");

  a_result_gap :
  assert property (@(posedge clk) disable iff (!rst_n) mu_valid |-> since_result_q >= RESULT_GAP)
  else $error("align: multiplier results closer than %0d cycles", RESULT_GAP);

  // STORED DELAYS
  for (genvar gp = 0; gp < N_CHAIN * 2; gp++) begin : g_pair
    a_reconfig_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      al_reconfig_i[gp] |=> al_delay_o[(2*gp)*16+:16] == '0 && al_delay_o[(2*gp+1)*16+:16] == '0)
    else
      $error(
          "align: stored delays of chain %0d pair %0d survive a reconfiguration", gp / 2, gp % 2
      );
  end

  // An ended slot stores nothing, so a delay can only be cleared then. A
  // delay is stored only at the end of a done cycle of a live slot.
  logic ended_q;
  logic done_live_q;
  logic cleared_q;
  logic [N_CHAIN*4*16-1:0] delay_q;

  always_ff @(posedge clk) begin
    ended_q     <= ~al_live_i;
    done_live_q <= al_done & al_live_i;
    cleared_q   <= |al_reconfig_i;
    delay_q     <= al_delay_o;
  end

  a_no_store_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    ended_q && !cleared_q |-> al_delay_o == delay_q)
  else $error("align: a delay was stored after the slot's outcome was decided");

  a_store_in_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    !done_live_q && !cleared_q |-> al_delay_o == delay_q)
  else $error("align: a delay was stored outside the done cycle of a live slot");

  c_end_in_search :
  cover property (@(posedge clk) disable iff (!rst_n) !al_live_i && busy_q);

  c_done_update :
  cover property (@(posedge clk) disable iff (!rst_n) al_done && al_outcome == OUT_UPDATE);

  c_done_fail :
  cover property (@(posedge clk) disable iff (!rst_n) al_done && al_outcome == OUT_ALIGN_FAIL);

  c_clear_busy :
  cover property (@(posedge clk) disable iff (!rst_n) slot_clear && busy_q);

endmodule
