// Formal harness of the observation FIFO: two marked writes must each come out exactly once, in order and in time.
module fuj_async_fifo_fv #(
    parameter integer ADDR_W = 4,
    parameter integer RATIO2 = 0
) (
    input wire       en_wr,         // free clock enables, used when RATIO2 = 0
    input wire       en_rd,
    input wire       rst_wr_pin_n,
    input wire       rst_rd_pin_n,
    input wire       wr_valid,
    input wire [1:0] wr_data
);
  localparam integer DEPTH = 1 << ADDR_W;
  localparam [1:0] MARK_A = 2'd1;
  localparam [1:0] MARK_B = 2'd2;
  // Read edges from the push of A until A is on the output: two to see the
  // pointer, and one pop for A and for each of the entries ahead of it.
  localparam integer DELIVER_EDGES = DEPTH + 2;

  // CLOCKS
  // Free enables give any ratio and any phase, including bursts of one
  // clock only. RATIO2 = 1 gives a read clock of twice the write rate with
  // aligned rising edges, as at the block's own 2:1.
  reg clk_wr = 1'b0;
  reg clk_rd = 1'b0;
  reg [1:0] phase = 2'd0;

  always @($global_clock) begin
    phase <= phase + 2'd1;
    if (RATIO2 != 0) begin
      clk_rd <= ~clk_rd;
      if (!phase[0]) clk_wr <= ~clk_wr;
    end else begin
      if (en_wr) clk_wr <= ~clk_wr;
      if (en_rd) clk_rd <= ~clk_rd;
    end
  end

  // RESETS
  // The FIFO passes both reset inputs through its own reset synchronizers,
  // so free pins that rise at any time cover every legal input.
  wire rst_wr_n = rst_wr_pin_n;
  wire rst_rd_n = rst_rd_pin_n;

  reg  init = 1'b1;
  always @($global_clock) init <= 1'b0;

  always @(*) begin
    if (init) assume (!rst_wr_pin_n && !rst_rd_pin_n);
  end

  // DUT
  wire       wr_ready;
  wire       rd_valid;
  wire [1:0] rd_data;
  wire       peer_down;

  fuj_async_fifo #(
      .DATA_W(2),
      .ADDR_W(ADDR_W)
  ) dut (
      .clk_wr        (clk_wr),
      .rst_wr_n      (rst_wr_n),
      .clk_rd        (clk_rd),
      .rst_rd_n      (rst_rd_n),
      .af_wr_valid_i (wr_valid),
      .af_wr_ready_o (wr_ready),
      .af_wr_data_i  (wr_data),
      .af_rd_valid_o (rd_valid),
      .af_rd_data_o  (rd_data),
      .af_peer_down_o(peer_down)
  );

  // MARKED WRITES
  // A is written at most once, B at most once and only after A. A marked
  // write is live until any reset, which clears both sides together.
  wire rst_both_n = rst_wr_n & rst_rd_n;
  wire push = wr_valid & wr_ready;
  wire out_a = rd_valid && rd_data == MARK_A;
  wire out_b = rd_valid && rd_data == MARK_B;

  reg a_pushed = 1'b0;
  reg b_pushed = 1'b0;
  reg a_live = 1'b0;
  reg b_live = 1'b0;
  reg b_behind_a = 1'b0;  // B pushed while A was live
  reg a_read = 1'b0;
  reg b_read = 1'b0;
  reg [4:0] a_wait = 5'd0;  // read edges since A was pushed, saturating

  always @(*) begin
    if (a_pushed) assume (wr_data != MARK_A);
    if (!a_pushed || b_pushed) assume (wr_data != MARK_B);
  end

  always @(posedge clk_wr) begin
    if (push && wr_data == MARK_A) a_pushed <= 1'b1;
    if (push && wr_data == MARK_B) b_pushed <= 1'b1;
  end

  always @(posedge clk_wr or negedge rst_both_n) begin
    if (!rst_both_n) begin
      a_live <= 1'b0;
      b_live <= 1'b0;
      b_behind_a <= 1'b0;
    end else begin
      if (push && wr_data == MARK_A) a_live <= 1'b1;
      if (push && wr_data == MARK_B) begin
        b_live <= 1'b1;
        b_behind_a <= a_live;
      end
    end
  end

  always @(posedge clk_rd) begin
    if (out_a) a_read <= 1'b1;
    if (out_b) b_read <= 1'b1;
  end

  always @(posedge clk_rd or negedge rst_both_n) begin
    if (!rst_both_n) a_wait <= 5'd0;
    else if (a_live && !a_read && !out_a && a_wait != 5'h1f) a_wait <= a_wait + 5'd1;
  end

  // PROPERTIES
  always @(*) begin
    if (!init) begin
      // nothing duplicated, nothing from before a reset, nothing invented
      assert (!out_a || (a_live && !a_read));
      assert (!out_b || (b_live && !b_read));
      // in order
      assert (!(out_b && b_behind_a) || a_read);
      // nothing lost, and delivered within a bound of read edges
      assert (!(a_live && !a_read) || a_wait <= DELIVER_EDGES);
      // no transfer while either side is in reset
      assert (!wr_ready || rst_both_n);
      assert (!rd_valid || rst_both_n);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (!init) begin
      cover (b_read && b_behind_a);
      cover (a_live && a_wait == DELIVER_EDGES);
    end
  end
endmodule
