// Asynchronous FIFO of the observation path with gray pointers and a joint flush on either reset.
module fuj_async_fifo #(
    parameter integer DATA_W = 37,
    parameter integer ADDR_W = 4    // at least 2
) (
    input  wire              clk_wr,
    input  wire              rst_wr_n,
    input  wire              clk_rd,
    input  wire              rst_rd_n,
    input  wire              af_wr_valid_i,
    output reg               af_wr_ready_o,
    input  wire [DATA_W-1:0] af_wr_data_i,
    output reg               af_rd_valid_o,
    output reg  [DATA_W-1:0] af_rd_data_o,
    output wire              af_peer_down_o
);

  localparam integer PTR_W = ADDR_W + 1;
  localparam integer DEPTH = 1 << ADDR_W;

  function [PTR_W-1:0] af_gray;
    input [PTR_W-1:0] bin;
    begin
      af_gray = bin ^ (bin >> 1);
    end
  endfunction

  // JOINT RESETS
  // Either reset clears both pointers in the same instant, and each side
  // leaves reset two of its own edges after both inputs are high. The other
  // side's reset therefore enters each domain through a reset synchronizer.
  wire af_rst_both_n;
  wire af_wr_rst_n;
  wire af_rd_rst_n;

  assign af_rst_both_n = rst_wr_n & rst_rd_n;

  fuj_rst_sync u_rst_wr (
      .clk    (clk_wr),
      .rst_n_i(af_rst_both_n),
      .rst_n_o(af_wr_rst_n)
  );

  fuj_rst_sync u_rst_rd (
      .clk    (clk_rd),
      .rst_n_i(af_rst_both_n),
      .rst_n_o(af_rd_rst_n)
  );

  // STORAGE
  // Never read before it is written, so it needs no reset.
  reg  [DATA_W-1:0] af_mem_q                                             [0:DEPTH-1];

  // WRITE SIDE
  reg  [ PTR_W-1:0] af_wr_bin_q;
  reg  [ PTR_W-1:0] af_wr_gray_q;
  reg               af_rd_live_q;  // read side out of reset, read domain
  wire              af_wr_open;  // read side seen live, write domain
  wire [ PTR_W-1:0] af_wr_rd_gray;  // read pointer in the write domain
  wire              af_wr_push;
  wire [ PTR_W-1:0] af_wr_bin_next;
  wire [ PTR_W-1:0] af_wr_gray_next;
  wire              af_wr_full_next;

  fuj_sync u_sync_live (
      .clk   (clk_wr),
      .rst_n (af_wr_rst_n),
      .sy_d_i(af_rd_live_q),
      .sy_q_o(af_wr_open)
  );

  assign af_wr_push = af_wr_valid_i & af_wr_ready_o;
  assign af_wr_bin_next = af_wr_bin_q + {{(PTR_W - 1) {1'b0}}, af_wr_push};
  assign af_wr_gray_next = af_gray(af_wr_bin_next);
  assign af_wr_full_next = af_wr_gray_next == {~af_wr_rd_gray[PTR_W-1:PTR_W-2], af_wr_rd_gray[PTR_W-3:0]};

  always @(posedge clk_wr or negedge af_wr_rst_n) begin
    if (!af_wr_rst_n) begin
      af_wr_bin_q   <= {PTR_W{1'b0}};
      af_wr_gray_q  <= {PTR_W{1'b0}};
      af_wr_ready_o <= 1'b0;
    end else begin
      af_wr_bin_q   <= af_wr_bin_next;
      af_wr_gray_q  <= af_wr_gray_next;
      af_wr_ready_o <= af_wr_open & ~af_wr_full_next;
    end
  end

  always @(posedge clk_wr) begin
    if (af_wr_push) af_mem_q[af_wr_bin_q[ADDR_W-1:0]] <= af_wr_data_i;
  end

  // POINTER SYNCHRONIZERS
  reg  [PTR_W-1:0] af_rd_gray_q;
  wire [PTR_W-1:0] af_rd_wr_gray;  // write pointer in the read domain

  genvar bit_idx;
  generate
    for (bit_idx = 0; bit_idx < PTR_W; bit_idx = bit_idx + 1) begin : g_ptr_sync
      fuj_sync u_sync_wr_ptr (
          .clk   (clk_rd),
          .rst_n (af_rd_rst_n),
          .sy_d_i(af_wr_gray_q[bit_idx]),
          .sy_q_o(af_rd_wr_gray[bit_idx])
      );

      fuj_sync u_sync_rd_ptr (
          .clk   (clk_wr),
          .rst_n (af_wr_rst_n),
          .sy_d_i(af_rd_gray_q[bit_idx]),
          .sy_q_o(af_wr_rd_gray[bit_idx])
      );
    end
  endgenerate

  // READ SIDE
  // Every entry is popped as soon as its write is visible, so there is no
  // read enable and the occupancy stays at the synchronizer delay.
  reg  [PTR_W-1:0] af_rd_bin_q;
  wire             af_rd_pop;
  wire [PTR_W-1:0] af_rd_bin_next;

  assign af_rd_pop = af_rd_gray_q != af_rd_wr_gray;
  assign af_rd_bin_next = af_rd_bin_q + {{(PTR_W - 1) {1'b0}}, af_rd_pop};

  always @(posedge clk_rd or negedge af_rd_rst_n) begin
    if (!af_rd_rst_n) begin
      af_rd_live_q  <= 1'b0;
      af_rd_bin_q   <= {PTR_W{1'b0}};
      af_rd_gray_q  <= {PTR_W{1'b0}};
      af_rd_valid_o <= 1'b0;
      af_rd_data_o  <= {DATA_W{1'b0}};
    end else begin
      af_rd_live_q  <= 1'b1;
      af_rd_bin_q   <= af_rd_bin_next;
      af_rd_gray_q  <= af_gray(af_rd_bin_next);
      af_rd_valid_o <= af_rd_pop;
      if (af_rd_pop) af_rd_data_o <= af_mem_q[af_rd_bin_q[ADDR_W-1:0]];
    end
  end

  // WRITE SIDE STATE SEEN FROM THE READ DOMAIN
  // The write side stays closed for at least three read edges after any
  // reset, so this copy under the read domain's own reset never misses one.
  wire af_rd_peer_open;

  fuj_sync u_sync_open (
      .clk   (clk_rd),
      .rst_n (rst_rd_n),
      .sy_d_i(af_wr_open),
      .sy_q_o(af_rd_peer_open)
  );

  assign af_peer_down_o = ~af_rd_peer_open;
endmodule
