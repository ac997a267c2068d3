// Output buffer and advance rules of one chain.
module fuj_chain_chk #(
    parameter int BEAT_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic adv,
    input logic s_axis_tready,
    input logic head_valid,
    input logic tail_valid,
    input logic push,
    input logic [BEAT_W-1:0] push_data,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [BEAT_W-1:0] m_axis_tdata
);

  // REFERENCE QUEUE
  // Three places, so an overflow of the two-entry buffer shows as a count
  // of three instead of a silent overwrite.
  logic [BEAT_W-1:0] model_q[3];
  logic [1:0] model_count_q;
  logic out_of_reset_q;

  wire model_pop = m_axis_tvalid & m_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q  <= 2'd0;
      out_of_reset_q <= 1'b0;
    end else begin
      automatic logic [BEAT_W-1:0] next_q[3] = model_q;
      automatic int count = int'(model_count_q);
      out_of_reset_q <= 1'b1;
      if (model_pop && count > 0) begin
        next_q[0] = next_q[1];
        next_q[1] = next_q[2];
        count = count - 1;
      end
      if (push && count < 3) begin
        next_q[count] = push_data;
        count = count + 1;
      end
      model_q <= next_q;
      model_count_q <= 2'(count);
    end
  end

  // OCCUPANCY
  a_two_entries :
  assert property (@(posedge clk) disable iff (!rst_n) model_count_q <= 2'd2)
  else $error("output buffer holds more than two beats");

  a_tail_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> head_valid);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_count_q == 2'(head_valid) + 2'(tail_valid))
  else $error("buffer occupancy differs from pushes minus pops");

  // ADVANCE
  // An output stall drops adv in the next cycle, and adv rises again only
  // with the buffer empty.
  wire stall = m_axis_tvalid & ~m_axis_tready;
  wire buffer_empty = ~head_valid & ~tail_valid;

  a_stall_stops_adv :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> !adv)
  else $error("adv high in the cycle after an output stall");

  a_adv_holds :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && adv && !stall |=> adv)
  else $error("adv fell without an output stall");

  a_adv_rises_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && $rose(
      adv
  ) |-> buffer_empty)
  else $error("adv rose with a beat still in the output buffer");

  a_empty_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && !adv && buffer_empty |=>
      adv)
  else $error("adv stays low with the output buffer empty");

  a_full_stops_adv :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> !adv);

  a_ready_is_adv :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready == adv);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !tail_valid);

  // LATENCY
  // The bind connects neither the input valid nor the chain latency, so both
  // are read from the bound chain by upward name. Every valid beat is first
  // presented after exactly L cycles with adv high, its entry cycle included,
  // and after exactly L cycles when no output stall fell in between.
  wire in_valid = fuj_chain.s_axis_tvalid;
  wire [31:0] lat = 32'(fuj_chain.FWD_LAT + 2);

  logic [31:0] adv_count_q;  // cycles with adv high before this one
  logic [31:0] cycle_q;
  logic [31:0] last_stall_q;  // last stall cycle before this one
  logic stalled_q;  // a stall was seen since reset
  logic [7:0] seq_in_q;  // valid beats entered
  logic [7:0] seq_first_q;  // valid beats presented at least once
  logic [7:0] seq_pop_q;  // valid beats taken
  logic [31:0] entry_adv_q[256];
  logic [31:0] entry_cycle_q[256];

  wire pending = seq_first_q != seq_in_q;
  wire first_shown = m_axis_tvalid && seq_pop_q == seq_first_q && pending;
  wire [31:0] oldest_adv = adv_count_q - entry_adv_q[seq_first_q];
  wire [31:0] oldest_age = cycle_q - entry_cycle_q[seq_first_q];
  wire oldest_clean = !stalled_q || last_stall_q - entry_cycle_q[seq_first_q] > 32'h8000_0000;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_count_q <= '0;
      cycle_q <= '0;
      last_stall_q <= '0;
      stalled_q <= 1'b0;
      seq_in_q <= '0;
      seq_first_q <= '0;
      seq_pop_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (adv) adv_count_q <= adv_count_q + 1'b1;
      if (stall) begin
        last_stall_q <= cycle_q;
        stalled_q <= 1'b1;
      end
      if (adv && in_valid) begin
        entry_adv_q[seq_in_q] <= adv_count_q;
        entry_cycle_q[seq_in_q] <= cycle_q;
        seq_in_q <= seq_in_q + 1'b1;
      end
      if (first_shown) seq_first_q <= seq_first_q + 1'b1;
      if (model_pop) seq_pop_q <= seq_pop_q + 1'b1;
    end
  end

  a_beat_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> oldest_adv <= lat)
  else $error("beat still inside the pipeline after L cycles with adv high");

  a_latency_in_adv :
  assert property (@(posedge clk) disable iff (!rst_n) first_shown |-> oldest_adv == lat)
  else $error("beat presented after %0d cycles with adv high, L is %0d", oldest_adv, lat);

  a_waits_only_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending && oldest_adv == lat && !first_shown |-> !adv)
  else $error("beat waits in the output buffer while adv is high");

  a_latency_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending && oldest_clean && oldest_age == lat |-> first_shown)
  else $error("beat not presented exactly L cycles after entry with no stall in between");

  // ORDER AND INTEGRITY
  a_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (model_count_q != 2'd0))
  else $error("m_axis_tvalid differs from the reference queue");

  a_data_matches :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tdata == model_q[0])
  else $error("beat lost, duplicated or reordered in the output buffer");
endmodule
