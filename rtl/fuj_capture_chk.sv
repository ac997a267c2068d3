// Bound checker of the capture buffers, covering SRAM writes, reference start, gaps and the accumulator feed.
module fuj_capture_chk #(
    parameter int N_CHAIN = 8
) (
    input logic clk,
    input logic rst_n,
    input logic slot_clear,
    input logic [2:0] cp_chain_i,
    input logic [N_CHAIN-1:0] cp_valid_i,
    input logic [N_CHAIN-1:0] cp_even_i,
    input logic [N_CHAIN-1:0] cp_adv_i,
    input logic [N_CHAIN-1:0] cp_stall_i,
    input logic [10:0] cp_nom_delay,
    input logic cp_start,
    input logic cp_done,
    input logic [3:0] cp_outcome,
    input logic cp_half,
    input logic rg_start,
    input logic [11:0] rg_len,
    input logic rg_done,
    input logic [3:0] rg_outcome,
    input logic ref_we,
    input logic ref_rd,
    input logic [11:0] ref_addr,
    input logic obs_we,
    input logic obs_rd,
    input logic [11:0] obs_addr,
    input logic ca_valid,
    input logic ca_ready,
    input logic [95:0] ca_phi,
    input logic [31:0] ca_err,
    input logic ca_last
);

  localparam int REF_WORDS = 4096;
  localparam int OBS_WORDS = 4096;
  localparam int PRE_ROLL = 40;
  localparam int POST_ROLL = 2088;
  localparam logic [3:0] OUT_UPDATE = 4'd0;
  localparam logic [3:0] OUT_STREAM_GAP = 4'd3;

  // OWNER VIEW, ONE CYCLE LATE LIKE THE CAPTURE
  logic own_adv_q;
  logic own_valid_q;
  logic own_even_q;
  logic own_stall_q;

  function automatic logic pick(logic [N_CHAIN-1:0] v, logic [2:0] chain);
    for (int i = 0; i < N_CHAIN; i++) if (chain == 3'(i)) return v[i];
    return 1'b0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_adv_q   <= 1'b0;
      own_valid_q <= 1'b0;
      own_even_q  <= 1'b0;
      own_stall_q <= 1'b0;
    end else begin
      own_adv_q   <= pick(cp_adv_i, cp_chain_i);
      own_valid_q <= pick(cp_valid_i, cp_chain_i);
      own_even_q  <= pick(cp_even_i, cp_chain_i);
      own_stall_q <= pick(cp_stall_i, cp_chain_i);
    end
  end

  // PHASE TRACKING
  logic cap_q;  // capture started and not finished
  logic rep_q;  // replay started and not finished
  logic held_q;  // last capture ended with UPDATE and nothing cleared it
  logic quiet_q;  // slot_clear seen and no replay started since
  logic gap_prev_q;  // owner gap inside the window in the previous cycle
  int   refs_q;
  int   obs_q;
  int   obs_d1_q;  // obs_q one cycle back
  int   obs_d2_q;  // and two cycles back
  logic obs_we_d1_q;
  logic obs_we_d2_q;
  int   obs_len_q;  // observation samples the capture must store
  int   fed_q;
  int   fed_len_q;  // samples the replay must feed, after the warm-up
  wire  window = cap_q && !cp_done && refs_q < REF_WORDS;
  wire  gap_now = window && (!own_adv_q || !own_valid_q || own_stall_q);
  wire  take = ca_valid && ca_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_q <= 1'b0;
      rep_q <= 1'b0;
      held_q <= 1'b0;
      quiet_q <= 1'b1;
      gap_prev_q <= 1'b0;
      refs_q <= 0;
      obs_q <= 0;
      obs_d1_q <= 0;
      obs_d2_q <= 0;
      obs_we_d1_q <= 1'b0;
      obs_we_d2_q <= 1'b0;
      obs_len_q <= 0;
      fed_q <= 0;
      fed_len_q <= 0;
    end else if (slot_clear) begin
      cap_q <= 1'b0;
      rep_q <= 1'b0;
      held_q <= 1'b0;
      quiet_q <= 1'b1;
      gap_prev_q <= 1'b0;
    end else begin
      gap_prev_q <= gap_now;
      if (cp_start) begin
        cap_q <= 1'b1;
        held_q <= 1'b0;
        refs_q <= 0;
        obs_q <= 0;
        obs_d1_q <= 0;
        obs_d2_q <= 0;
        obs_we_d1_q <= 1'b0;
        obs_we_d2_q <= 1'b0;
        obs_len_q <= (PRE_ROLL + int'(cp_nom_delay) + POST_ROLL > OBS_WORDS) ? OBS_WORDS :
            PRE_ROLL + int'(cp_nom_delay) + POST_ROLL;
      end else begin
        if (ref_we) refs_q <= refs_q + 1;
        if (obs_we) obs_q <= obs_q + 1;
        obs_d1_q <= obs_q;
        obs_d2_q <= obs_d1_q;
        obs_we_d1_q <= obs_we;
        obs_we_d2_q <= obs_we_d1_q;
        if (cp_done) begin
          cap_q  <= 1'b0;
          held_q <= cp_outcome == OUT_UPDATE;
        end
      end
      if (rg_start) begin
        rep_q <= held_q;
        quiet_q <= 1'b0;
        fed_q <= 0;
        fed_len_q <= int'(rg_len);
      end else begin
        if (take) fed_q <= fed_q + 1;
        if (rg_done) rep_q <= 1'b0;
      end
    end
  end

  // PHASE HANDSHAKE
  // A start is only given to an idle unit.
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (cp_start || rg_start) |-> !cap_q && !rep_q);
  a_cp_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cp_done |-> cap_q);
  a_cp_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cp_done |=> !cp_done);
  a_rg_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rg_done |=> !rg_done);
  a_rg_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rg_start && !slot_clear && !held_q) |=> rg_done && rg_outcome == OUT_STREAM_GAP);

  // SRAM WRITES
  a_write_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_we || obs_we) |-> cap_q && !slot_clear);
  a_ref_read_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) (ref_rd || obs_rd) |-> rep_q && !ref_we && !obs_we);
  a_ref_even_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_we && refs_q == 0) |-> own_adv_q && own_even_q && ref_addr == 12'd0);

  // REFERENCE START
  // The beat in the owner view reached the capture tap two cycles earlier.
  // It starts the reference when sample 39 was stored before that cycle,
  // and the first such even beat must start it.
  a_ref_start_late_enough :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_we && refs_q == 0) |-> obs_d2_q >= PRE_ROLL)
  else $error("capture: reference started with %0d samples stored at the tap", obs_d2_q);
  a_ref_start_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (window && refs_q == 0 && !slot_clear && !gap_now && own_even_q && obs_d2_q >= PRE_ROLL) |->
      ref_we)
  else $error("capture: an even beat after the pre-roll did not start the reference");

  // h is set when no observation sample was stored in the start's tap cycle
  logic half_due_q;
  logic half_exp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_due_q <= 1'b0;
      half_exp_q <= 1'b0;
    end else begin
      half_due_q <= ref_we && refs_q == 0 && !slot_clear;
      if (ref_we && refs_q == 0) half_exp_q <= !obs_we_d2_q;
    end
  end

  a_ref_start_half :
  assert property (@(posedge clk) disable iff (!rst_n) half_due_q |-> cp_half == half_exp_q)
  else $error("capture: half bit does not match the observation write at the tap");
  a_ref_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_we |-> refs_q < REF_WORDS && ref_addr == refs_q[11:0] && own_adv_q && own_valid_q);
  a_ref_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_q && refs_q > 0 && refs_q < REF_WORDS && !slot_clear && !cp_done) |-> ref_we || gap_now);
  a_obs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) obs_we |-> obs_q < 4096);
  a_obs_read_captured :
  assert property (@(posedge clk) disable iff (!rst_n) obs_rd |-> int'(obs_addr) < obs_q);

  // OUTCOMES
  a_gap_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gap_now && !slot_clear) |=> cp_done && cp_outcome == OUT_STREAM_GAP);
  a_gap_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cp_done && cp_outcome == OUT_STREAM_GAP) |-> gap_prev_q);
  a_update_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cp_done && cp_outcome == OUT_UPDATE) |-> refs_q == REF_WORDS && obs_q == obs_len_q);
  a_update_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
      cp_done |-> cp_outcome == OUT_UPDATE || cp_outcome == OUT_STREAM_GAP);

  // ACCUMULATOR FEED
  a_quiet_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q |-> !ca_valid);
  a_clear_stops_feed :
  assert property (@(posedge clk) disable iff (!rst_n) slot_clear |=> !ca_valid);
  a_feed_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) ca_valid |-> rep_q);
  a_feed_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ca_valid && !ca_ready && !slot_clear) |=>
      ca_valid && $stable(
      ca_phi
  ) && $stable(
      ca_err
  ) && $stable(
      ca_last
  ));
  a_feed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> fed_q < fed_len_q && (ca_last == (fed_q == fed_len_q - 1)));
  a_feed_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rg_done && rg_outcome == OUT_UPDATE) |-> fed_q == fed_len_q);
endmodule
