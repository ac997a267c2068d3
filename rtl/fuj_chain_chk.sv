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
  a_adv_low_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset_q && !adv |-> tail_valid)
  else $error("adv low with room in the output buffer");

  a_full_stops_adv :
  assert property (@(posedge clk) disable iff (!rst_n) tail_valid |-> !adv);

  a_ready_is_adv :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tready == adv);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !tail_valid);

  // ORDER AND INTEGRITY
  a_valid_matches :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid == (model_count_q != 2'd0))
  else $error("m_axis_tvalid differs from the reference queue");

  a_data_matches :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tdata == model_q[0])
  else $error("beat lost, duplicated or reordered in the output buffer");
endmodule
