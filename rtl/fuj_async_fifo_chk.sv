// Bound checker of the observation FIFO: write rules, gray steps, order, resets and flush.
module fuj_async_fifo_chk #(
    parameter int ADDR_W = 4
) (
    input logic            clk_wr,
    input logic            clk_rd,
    input logic            af_wr_rst_n,
    input logic            af_rd_rst_n,
    input logic            af_wr_valid_i,
    input logic            af_wr_ready_o,
    input logic            af_wr_open,
    input logic [ADDR_W:0] af_wr_bin_q,
    input logic [ADDR_W:0] af_wr_gray_q,
    input logic            af_rd_live_q,
    input logic            af_rd_pop,
    input logic [ADDR_W:0] af_rd_bin_q,
    input logic [ADDR_W:0] af_rd_gray_q,
    input logic            af_rd_valid_o
);

  localparam int PTR_W = ADDR_W + 1;
  localparam int DEPTH = 1 << ADDR_W;

  // A reset that is low from time 0 has no edge, and the joint reset reaches
  // the pointers only through the FIFO's own synchronizers. The checks
  // therefore wait until each side has been in reset at one of its edges.
  bit wr_armed;
  bit rd_armed;

  initial begin
    wr_armed = 1'b0;
    rd_armed = 1'b0;
  end

  always @(posedge clk_wr) if (!af_wr_rst_n) wr_armed <= 1'b1;
  always @(posedge clk_rd) if (!af_rd_rst_n) rd_armed <= 1'b1;

  wire push = af_wr_valid_i & af_wr_ready_o;
  wire [PTR_W-1:0] occupancy = af_wr_bin_q - af_rd_bin_q;

  // WRITE RULES
  // The read pointer is read directly across the crossing. It is never
  // behind the write side's own copy, so a write into a full FIFO is caught.
  a_no_write_full :
  assert property (@(posedge clk_wr) disable iff (!af_wr_rst_n || !wr_armed) push |-> occupancy != PTR_W'(DEPTH))
  else $error("async_fifo: write while full");

  a_no_write_closed :
  assert property (@(posedge clk_wr) disable iff (!af_wr_rst_n || !wr_armed)
    !af_wr_ready_o |=> af_wr_bin_q == $past(
      af_wr_bin_q
  ))
  else $error("async_fifo: write pointer moved while tready was low");

  a_ready_needs_read_side :
  assert property (@(posedge clk_wr) disable iff (!wr_armed) af_wr_ready_o |-> af_wr_rst_n && af_rd_rst_n && af_rd_live_q)
  else $error("async_fifo: tready high while the read side is in reset or flushing");

  // GRAY POINTERS
  a_wr_gray_step :
  assert property (@(posedge clk_wr) disable iff (!af_wr_rst_n || !wr_armed) $countones(
      af_wr_gray_q ^ $past(af_wr_gray_q)
  ) <= 1)
  else $error("async_fifo: write gray pointer changed by more than one bit");

  a_rd_gray_step :
  assert property (@(posedge clk_rd) disable iff (!af_rd_rst_n || !rd_armed) $countones(
      af_rd_gray_q ^ $past(af_rd_gray_q)
  ) <= 1)
  else $error("async_fifo: read gray pointer changed by more than one bit");

  a_wr_gray_code :
  assert property (@(posedge clk_wr) disable iff (!wr_armed) af_wr_gray_q == (af_wr_bin_q ^ (af_wr_bin_q >> 1)))
  else $error("async_fifo: write gray pointer does not match its binary count");

  a_rd_gray_code :
  assert property (@(posedge clk_rd) disable iff (!rd_armed) af_rd_gray_q == (af_rd_bin_q ^ (af_rd_bin_q >> 1)))
  else $error("async_fifo: read gray pointer does not match its binary count");

  // SCOREBOARD
  // Every write takes the next number of a count that no reset clears, and
  // the slot it lands in keeps that number. Reads must return consecutive
  // numbers, and after a reset the first read must be the first write after
  // it, so nothing is lost, repeated, reordered or left over from before.
  int unsigned wr_seq;  // any start value, the checks are relative
  int unsigned rd_exp;
  int unsigned slot_seq[DEPTH];

  always_ff @(posedge clk_wr) begin
    if (af_wr_rst_n && push) begin
      slot_seq[af_wr_bin_q[ADDR_W-1:0]] <= wr_seq;
      wr_seq <= wr_seq + 1;
    end
  end

  always_ff @(posedge clk_rd or negedge af_rd_rst_n) begin
    if (!af_rd_rst_n) rd_exp <= wr_seq;
    else if (af_rd_pop) rd_exp <= rd_exp + 1;
  end

  a_read_in_order :
  assert property (@(posedge clk_rd) disable iff (!af_rd_rst_n || !rd_armed)
    af_rd_pop |-> slot_seq[af_rd_bin_q[ADDR_W-1:0]] == rd_exp)
  else
    $error("async_fifo: read %0d, expected write %0d", slot_seq[af_rd_bin_q[ADDR_W-1:0]], rd_exp);

  a_read_all :
  assert property (@(posedge clk_rd) disable iff (!af_rd_rst_n || !af_wr_rst_n || !rd_armed)
    af_rd_bin_q == af_wr_bin_q |-> rd_exp == wr_seq)
  else $error("async_fifo: pointers equal with %0d writes unread", wr_seq - rd_exp);

  // DELIVERY BOUND
  // Every write is popped within DEPTH + 2 read edges, the bound of the order
  // proof. Each slot keeps the read-edge count at its write.
  int unsigned rd_edges;
  int unsigned slot_edge[DEPTH];

  always_ff @(posedge clk_rd) rd_edges <= rd_edges + 1;

  always_ff @(posedge clk_wr) begin
    if (af_wr_rst_n && push) slot_edge[af_wr_bin_q[ADDR_W-1:0]] <= rd_edges;
  end

  a_read_in_time :
  assert property (@(posedge clk_rd) disable iff (!af_rd_rst_n || !rd_armed)
    af_rd_pop |-> rd_edges - slot_edge[af_rd_bin_q[ADDR_W-1:0]] <= DEPTH + 2)
  else
    $error(
        "async_fifo: entry popped %0d read edges after its write",
        rd_edges - slot_edge[af_rd_bin_q[ADDR_W-1:0]]
    );

  // RESET AND FLUSH
  a_no_read_closed :
  assert property (@(posedge clk_rd) disable iff (!rd_armed) af_rd_pop |-> af_rd_rst_n && af_wr_rst_n && af_wr_open)
  else $error("async_fifo: read while a side is in reset or flushing");

  a_valid_after_pop :
  assert property (@(posedge clk_rd) disable iff (!af_rd_rst_n || !rd_armed) af_rd_valid_o |-> $past(
      af_rd_pop
  ))
  else $error("async_fifo: output valid without a pop");

  c_full :
  cover property (@(posedge clk_wr) disable iff (!af_wr_rst_n || !wr_armed) occupancy == PTR_W'(DEPTH));
endmodule
