// Bound checker of the correlation accumulator: sample handshake, phase handshake and clears.
module fuj_corr_acc_chk (
    input logic clk,
    input logic rst_n,
    input logic slot_clear,
    input logic ca_start,
    input logic ca_valid,
    input logic ca_ready,
    input logic [95:0] ca_phi,
    input logic [31:0] ca_err,
    input logic ca_last,
    input logic ca_done,
    input logic [3:0] ca_outcome,
    input logic [128*96-1:0] ca_acc_flat,
    input logic [5:0] ca_we_s3
);

  localparam int SPACING = 6;  // cycles per accumulated sample
  localparam int FILL = 3;  // samples that only fill the lag history
  localparam logic [3:0] OUT_UPDATE = 4'd0;

  // PHASE TRACKING
  logic busy_q;  // a start is waiting for its done
  logic last_in_q;  // the last sample of the stream was taken
  logic quiet_q;  // done or cleared, and no start since
  int   taken_q;
  int   since_take_q;
  wire  clear = ca_start | slot_clear;
  wire  take = ca_valid & ca_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      last_in_q <= 1'b0;
      quiet_q <= 1'b1;
      taken_q <= 0;
      since_take_q <= SPACING;
    end else if (clear) begin
      busy_q <= ca_start & ~slot_clear;
      last_in_q <= 1'b0;
      quiet_q <= slot_clear;
      taken_q <= 0;
      since_take_q <= SPACING;
    end else begin
      if (ca_done) begin
        busy_q  <= 1'b0;
        quiet_q <= 1'b1;
      end
      if (take) begin
        last_in_q <= ca_last;
        taken_q <= taken_q + 1;
        since_take_q <= 1;
      end else if (since_take_q < SPACING) begin
        since_take_q <= since_take_q + 1;
      end
    end
  end

  // SAMPLE HANDSHAKE
  logic waiting_q;  // a sample was offered and not taken
  logic [95:0] phi_q;
  logic [31:0] err_q;
  logic last_q;

  always_ff @(posedge clk) begin
    waiting_q <= ca_valid & ~ca_ready & ~clear;
    phi_q <= ca_phi;
    err_q <= ca_err;
    last_q <= ca_last;
  end

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    waiting_q |-> ca_valid && ca_phi == phi_q && ca_err == err_q && ca_last == last_q)
  else $error("corr_acc: sample changed or withdrawn while waiting for ready");

  a_take_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> busy_q && !last_in_q)
  else $error("corr_acc: sample taken outside a stream");

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && taken_q > FILL |-> since_take_q >= SPACING)
  else $error("corr_acc: samples taken closer than %0d cycles", SPACING);

  // PHASE HANDSHAKE
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) ca_done |-> busy_q && last_in_q)
  else $error("corr_acc: done without a start and a last sample");

  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) ca_done |-> ca_outcome == OUT_UPDATE)
  else $error("corr_acc: outcome %0d", ca_outcome);

  // CLEARS AND QUIET ACCUMULATORS
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !(|ca_acc_flat))
  else $error("corr_acc: accumulators not zero after start or slot_clear");

  a_no_write_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_q || ca_done |-> ca_we_s3 == '0)
  else $error("corr_acc: accumulation after done or slot_clear");

  logic [128*96-1:0] acc_q;
  logic keep_q;  // the accumulators must not change in this cycle

  always_ff @(posedge clk) begin
    acc_q  <= ca_acc_flat;
    keep_q <= (quiet_q | ca_done) & ~clear;
  end

  a_stable_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) keep_q |-> ca_acc_flat == acc_q)
  else $error("corr_acc: accumulators changed after done or slot_clear");

  c_done :
  cover property (@(posedge clk) disable iff (!rst_n) ca_done);

  c_clear_busy :
  cover property (@(posedge clk) disable iff (!rst_n) slot_clear && busy_q && taken_q > FILL);

endmodule
