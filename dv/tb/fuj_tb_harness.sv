`timescale 1ps / 1ps

module fuj_tb_harness #(
    parameter integer N_CHAIN = 8,
    parameter integer FRAME_SLOTS = 32,
    parameter integer CFR_EN = 0,
    parameter integer FIFTH_EN = 1,
    parameter integer FARROW_EN = 1
);

  localparam longint HALF_DP = 1085;  // ps, 460.8 MHz rounded to whole picoseconds
  localparam longint HALF_OBS = 2 * HALF_DP;

  // CLOCKS
  // One process makes both clocks, so with no offset every rising clk_obs
  // edge falls in the same time step as a rising clk_dp edge, as the 2:1
  // contract requires. +CLK_OFFSET delays clk_obs by whole picoseconds.
  logic clk_dp = 1'b0;
  logic clk_obs = 1'b0;
  int   clk_offset = 0;
  bit   clk_obs_hold = 1'b0;  // clk_obs stays low while set, with no reset

  initial begin
    longint t_dp;
    longint t_obs;
    longint t_next;
    void'($value$plusargs("CLK_OFFSET=%d", clk_offset));
    if (clk_offset < 0 || clk_offset >= 2 * HALF_OBS)
      $fatal(1, "CLK_OFFSET outside 0 .. %0d", 2 * HALF_OBS - 1);
    t_dp  = HALF_DP;
    t_obs = HALF_DP + longint'(clk_offset);
    forever begin
      t_next = (t_dp < t_obs) ? t_dp : t_obs;
      #(t_next - $time);
      if (t_dp == t_next) begin
        clk_dp = ~clk_dp;
        t_dp += HALF_DP;
      end
      if (t_obs == t_next) begin
        if (!clk_obs_hold || clk_obs) clk_obs = ~clk_obs;
        t_obs += HALF_OBS;
      end
    end
  end

  // CLK_OBS STOP AND RESTART
  // With no CLK_OFFSET every clk_obs toggle time is a rising clk_dp edge, so
  // clk_obs held low and released rises again on a rising clk_dp edge, in the
  // 2:1 phase that the block requires. Called in the time step of a rising
  // clk_obs edge, the task holds clk_obs low from the next clk_dp edge and
  // returns in the time step of the rising edge gap clk_dp cycles later.
  task automatic clk_obs_gap(input int gap);
    if (clk_obs !== 1'b1 || gap < 2)
      $fatal(1, "bench: clk_obs_gap(%0d) off a rising clk_obs edge", gap);
    clk_obs_hold = 1'b1;
    repeat (gap - 1) @(posedge clk_dp);
    clk_obs_hold = 1'b0;
    @(posedge clk_dp);
  endtask

  // DUT PORTS
  // The observation stream has no initial value here, because it is driven
  // procedurally by one bench and by the ORx model's ports in the others.
  logic                  rst_dp_n = 1'b1;
  logic                  rst_obs_n = 1'b1;
  logic [   N_CHAIN-1:0] s_axis_tvalid = '0;
  wire  [   N_CHAIN-1:0] s_axis_tready;
  logic [N_CHAIN*64-1:0] s_axis_tdata = '0;
  wire  [   N_CHAIN-1:0] m_axis_tvalid;
  logic [   N_CHAIN-1:0] m_axis_tready = '0;
  wire  [N_CHAIN*64-1:0] m_axis_tdata;
  logic                  s_axis_orx_tvalid;
  wire                   s_axis_orx_tready;
  logic [          31:0] s_axis_orx_tdata;
  logic [           4:0] s_axis_orx_tuser;
  wire                   orx_retune;
  wire  [           2:0] orx_chain;
  wire  [          15:0] orx_tune;
  wire  [          15:0] orx_settle;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          15:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  wire  [          31:0] prdata;
  wire                   pready;
  wire                   pslverr;
  wire  [   N_CHAIN-1:0] irq;

  fuj_dpd_top #(
      .N_CHAIN(N_CHAIN),
      .FRAME_SLOTS(FRAME_SLOTS),
      .CFR_EN(CFR_EN),
      .FIFTH_EN(FIFTH_EN),
      .FARROW_EN(FARROW_EN)
  ) u_dut (
      .clk_dp(clk_dp),
      .rst_dp_n(rst_dp_n),
      .clk_obs(clk_obs),
      .rst_obs_n(rst_obs_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .s_axis_orx_tvalid(s_axis_orx_tvalid),
      .s_axis_orx_tready(s_axis_orx_tready),
      .s_axis_orx_tdata(s_axis_orx_tdata),
      .s_axis_orx_tuser(s_axis_orx_tuser),
      .orx_retune(orx_retune),
      .orx_chain(orx_chain),
      .orx_tune(orx_tune),
      .orx_settle(orx_settle),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // POWER-ON RESET
  // The pins fall at 1 ps, so the asynchronous resets act on the random
  // initial state before the first clock edge. Each pin rises on falling
  // clk_dp edge number hold_dp or hold_obs.
  task automatic power_on_reset(input int hold_dp, input int hold_obs);
    if ($time == 0) #1;
    rst_dp_n  = 1'b0;
    rst_obs_n = 1'b0;
    for (int i = 1; i <= hold_dp || i <= hold_obs; i++) begin
      @(negedge clk_dp);
      if (i == hold_obs) rst_obs_n = 1'b1;
      if (i == hold_dp) rst_dp_n = 1'b1;
    end
  endtask

  // APB MASTER
  // Setup and enable are driven on falling clk_dp edges only, and pready,
  // prdata and pslverr are taken at the rising edge, before the DUT's
  // registers move, as a flop would take them. wait_states counts the access
  // edges with pready low. An access that sees no pready for hang_limit edges
  // out of datapath reset is abandoned with hung set.
  time apb_release_time = '1;  // no release yet

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input logic [2:0] prot, input int hang_limit,
                            output logic [31:0] rdata, output bit err, output int wait_states,
                            output bit hung);
    int waiting;
    if (clk_dp) @(negedge clk_dp);
    if ($time == apb_release_time)
      $fatal(1, "bench: APB setup driven in the time step of a release");
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= strb;
    pprot   <= prot;
    @(posedge clk_dp);
    @(negedge clk_dp);
    penable <= 1'b1;
    wait_states = 0;
    waiting = 0;
    hung = 1'b0;
    forever begin
      @(posedge clk_dp);
      if (pready === 1'b1) break;
      wait_states++;
      waiting = rst_dp_n ? waiting + 1 : 0;
      if (waiting > hang_limit) begin
        hung = 1'b1;
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
  endtask

  // The simulator (Verilator 5.052) commits the nonblocking assignments of one
  // time step in source order, so a release and a setup in the same step could
  // leave psel low. A setup therefore waits for a falling edge and stops the
  // run if a release shares its step.
  function automatic void apb_release();
    psel    <= 1'b0;
    penable <= 1'b0;
    apb_release_time = $time;
  endfunction

endmodule
