`timescale 1ps / 1ps

// Reset of the gate netlist from an unknown state, with its control outputs checked for known values.
module fuj_tb_xstart #(
    parameter integer N_CHAIN = 2,
    parameter integer FRAME_SLOTS = 32,
    parameter integer CFR_EN = 0,
    parameter integer FIFTH_EN = 0,
    parameter integer FARROW_EN = 0
);
  `include "fuj_regmap.vh"

  localparam integer RESET_CYCLES = 16;  // both pins low, 8 clk_obs cycles
  localparam integer OBS_LAG = 12;  // the observation pin rises this many clk_dp cycles later
  localparam integer SYNC_EDGES = 2;
  localparam integer WINDOW = 4096;  // clk_dp cycles checked after the datapath reset ends
  localparam integer APB_HANG = 64;

  // CLOCKS
  // One process makes both clocks, so every rising clk_obs edge falls on a
  // rising clk_dp edge.
  reg clk_dp = 1'b0;
  reg clk_obs = 1'b0;

  initial begin
    forever begin
      #1085;
      clk_dp  = 1'b1;
      clk_obs = ~clk_obs;
      #1085;
      clk_dp = 1'b0;
    end
  end

  // DUT PORTS
  reg                   rst_dp_n = 1'bx;
  reg                   rst_obs_n = 1'bx;
  reg  [   N_CHAIN-1:0] s_axis_tvalid = {N_CHAIN{1'b0}};
  wire [   N_CHAIN-1:0] s_axis_tready;
  reg  [N_CHAIN*64-1:0] s_axis_tdata = {N_CHAIN * 64{1'b0}};
  wire [   N_CHAIN-1:0] m_axis_tvalid;
  reg  [   N_CHAIN-1:0] m_axis_tready = {N_CHAIN{1'b0}};
  wire [N_CHAIN*64-1:0] m_axis_tdata;
  reg                   s_axis_orx_tvalid = 1'b0;
  wire                  s_axis_orx_tready;
  reg  [          31:0] s_axis_orx_tdata = 32'd0;
  reg  [           4:0] s_axis_orx_tuser = 5'd0;
  wire                  orx_retune;
  wire [           2:0] orx_chain;
  wire [          15:0] orx_tune;
  wire [          15:0] orx_settle;
  reg                   psel = 1'b0;
  reg                   penable = 1'b0;
  reg                   pwrite = 1'b0;
  reg  [          15:0] paddr = 16'd0;
  reg  [          31:0] pwdata = 32'd0;
  reg  [           3:0] pstrb = 4'd0;
  reg  [           2:0] pprot = 3'd0;
  wire [          31:0] prdata;
  wire                  pready;
  wire                  pslverr;
  wire [   N_CHAIN-1:0] irq;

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

  // BENCH STATE
  // A pin that changes after edge k is first sampled by edge k + 1. The
  // logic leaves reset on the second edge of its own clock after that.
  integer        cyc = 0;  // rising clk_dp edges so far
  integer        errors = 0;
  integer        dp_assert_cyc = -1;  // first edge that samples rst_dp_n low
  integer        dp_rise_cyc = -1;  // first edge that samples rst_dp_n high again
  integer        obs_rise_cyc = -1;  // clk_dp edges before rst_obs_n rose
  integer        accesses = 0;
  integer        data_x_beats = 0;
  reg     [63:0] lfsr = 64'h9e37_79b9_7f4a_7c15;
  reg            traffic = 1'b0;

  always @(posedge clk_dp) cyc <= cyc + 1;

  // Only the first errors are printed, with their details.
  localparam integer PRINT_ERRORS = 20;

  task fail;
    input [8*64-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= PRINT_ERRORS) $display("XSTART FAIL cycle %0d: %0s", cyc, what);
    end
  endtask

  // PORT CHECKS
  // Outputs are sampled on the falling edge, half a cycle after the rising
  // edge that launched them.
  wire [3*N_CHAIN+38:0] control_out = {
    s_axis_tready,
    m_axis_tvalid,
    s_axis_orx_tready,
    orx_retune,
    orx_chain,
    orx_tune,
    orx_settle,
    pready,
    pslverr,
    irq
  };
  wire dp_in_reset = dp_assert_cyc >= 0 && (dp_rise_cyc < 0 || cyc <= dp_rise_cyc + SYNC_EDGES - 1);
  wire dp_running = dp_rise_cyc >= 0 && cyc >= dp_rise_cyc + SYNC_EDGES;

  // Two clk_obs edges span three or four clk_dp edges, so the observation
  // side is surely in reset through the second clk_dp edge after its pin rose.
  wire obs_in_reset = dp_in_reset || obs_rise_cyc < 0 || cyc <= obs_rise_cyc + 2;

  always @(negedge clk_dp) begin
    if (dp_assert_cyc >= 0 && cyc >= dp_assert_cyc) begin
      if (dp_in_reset) begin
        if (s_axis_tready !== {N_CHAIN{1'b0}}) fail("s_axis_tready not low in reset");
        if (m_axis_tvalid !== {N_CHAIN{1'b0}}) fail("m_axis_tvalid not low in reset");
        if (pready !== 1'b0) fail("pready not low in reset");
        if (irq !== {N_CHAIN{1'b0}}) fail("irq not low in reset");
        if ({orx_retune, orx_chain, orx_tune, orx_settle} !== 36'd0)
          fail("ORx control not low in reset");
      end
      if (obs_in_reset && s_axis_orx_tready !== 1'b0) fail("s_axis_orx_tready not low in reset");
      if (dp_running && ^control_out === 1'bx) begin
        fail("control output unknown after reset");
        if (errors <= PRINT_ERRORS) begin
          $display("  s_axis_tready %b m_axis_tvalid %b s_axis_orx_tready %b orx_retune %b",
                   s_axis_tready, m_axis_tvalid, s_axis_orx_tready, orx_retune);
          $display("  orx_chain %b orx_tune %b orx_settle %b pready %b pslverr %b irq %b",
                   orx_chain, orx_tune, orx_settle, pready, pslverr, irq);
        end
      end
      if (dp_running && (m_axis_tvalid & m_axis_tready) != 0 && ^m_axis_tdata === 1'bx)
        data_x_beats = data_x_beats + 1;
    end
  end

  // TRAFFIC
  // Every input is known from time zero. Once the datapath runs, every chain
  // gets valid beats on three cycles in four, the outputs stall one cycle in
  // eight and the ORx offers a constant sample.
  always @(negedge clk_dp) begin
    lfsr = {lfsr[62:0], lfsr[63] ^ lfsr[62] ^ lfsr[60] ^ lfsr[59]};
    if (traffic) begin
      s_axis_tvalid = {N_CHAIN{lfsr[1:0] != 2'b00}};
      s_axis_tdata = {N_CHAIN{lfsr[63:0] & 64'h3fff_3fff_3fff_3fff}};
      m_axis_tready = {N_CHAIN{lfsr[5:3] != 3'b000}};
      s_axis_orx_tvalid = 1'b1;
      s_axis_orx_tdata = 32'h0123_0456;
    end
  end

  // APB
  task apb_access;
    input write;
    input [15:0] address;
    input [31:0] data;
    output [31:0] read_data;
    output error;
    integer wait_cycles;
    begin
      psel   = 1'b1;
      pwrite = write;
      paddr  = address;
      pwdata = data;
      pstrb  = write ? 4'hf : 4'h0;
      @(negedge clk_dp);
      penable = 1'b1;
      wait_cycles = 0;
      @(posedge clk_dp);
      while (pready !== 1'b1 && wait_cycles < APB_HANG) begin
        wait_cycles = wait_cycles + 1;
        @(posedge clk_dp);
      end
      if (pready !== 1'b1) fail("APB access never completed");
      read_data = prdata;
      error = pslverr;
      if (!write && ^prdata === 1'bx) fail("prdata unknown on a completed read");
      @(negedge clk_dp);
      psel = 1'b0;
      penable = 1'b0;
      accesses = accesses + 1;
    end
  endtask

  task apb_expect;
    input write;
    input [15:0] address;
    input [31:0] data;
    input check_data;
    input [31:0] expected;
    input expected_error;
    reg [31:0] read_data;
    reg error;
    begin
      apb_access(write, address, data, read_data, error);
      if (error !== expected_error) begin
        fail("pslverr differs from the register map");
        if (errors <= PRINT_ERRORS)
          $display("  address %h write %0d pslverr %b", address, write, error);
      end
      if (check_data && read_data !== expected) begin
        fail("read data differ from the register map");
        if (errors <= PRINT_ERRORS)
          $display("  address %h read %h expected %h", address, read_data, expected);
      end
    end
  endtask

  // SEQUENCE
  localparam [31:0] BUILD_VALUE = N_CHAIN | FRAME_SLOTS << 4 | CFR_EN << 16 | FIFTH_EN << 17 |
      FARROW_EN << 18;

  integer c;
  integer i;
  reg [15:0] base;
  initial begin
    // The pins are unknown at power-up and fall before the first clock edge.
    // No edge may run with the pins high first, because known inputs would
    // then clear flops that the reset itself should clear.
    #1;
    rst_dp_n = 1'b0;
    rst_obs_n = 1'b0;
    dp_assert_cyc = 1;

    // a read waits through the reset
    @(negedge clk_dp);
    fork
      apb_expect(1'b0, {4'd0, FUJ_RG_ID}, 32'd0, 1'b1, FUJ_RM_ID_VALUE, 1'b0);
      begin
        repeat (RESET_CYCLES - 1) @(negedge clk_dp);
        rst_dp_n = 1'b1;
        dp_rise_cyc = cyc + 1;
        traffic = 1'b1;
        repeat (OBS_LAG) @(negedge clk_dp);
        rst_obs_n = 1'b1;
        obs_rise_cyc = cyc;
      end
    join

    // reset values under traffic
    apb_expect(1'b0, {4'd0, FUJ_RG_BUILD}, 32'd0, 1'b1, BUILD_VALUE, 1'b0);
    apb_expect(1'b0, {4'd0, FUJ_RG_MODE}, 32'd0, 1'b1, 32'd0, 1'b0);
    apb_expect(1'b0, {4'd0, FUJ_RG_FRAME_LEN}, 32'd0, 1'b1, FRAME_SLOTS, 1'b0);
    apb_expect(1'b0, {4'd0, FUJ_RG_SLOT_LEN}, 32'd0, 1'b1, 32'd40960, 1'b0);
    apb_expect(1'b0, {4'd0, FUJ_RG_SCHED_STATUS}, 32'd0, 1'b0, 32'd0, 1'b0);
    apb_expect(1'b0, {4'd0, FUJ_RG_QUAR_STATUS}, 32'd0, 1'b1, 32'd0, 1'b0);
    apb_expect(1'b0, {4'd0, FUJ_RG_IRQ_SUMMARY}, 32'd0, 1'b1, 32'd0, 1'b0);
    apb_expect(1'b0, {4'd0, FUJ_RG_FRAME_TABLE}, 32'd0, 1'b1, 32'd0, 1'b0);
    apb_expect(1'b0, 16'h0ffc, 32'd0, 1'b1, 32'd0, 1'b1);
    for (c = 0; c < N_CHAIN; c = c + 1) begin
      base = 16'h1000 * (c + 1);
      apb_expect(1'b0, base | FUJ_RC_CTRL, 32'd0, 1'b1, 32'd0, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_STATUS, 32'd0, 1'b0, 32'd0, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_IRQ_STATUS, 32'd0, 1'b1, 32'd0, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_LAST_OUTCOME, 32'd0, 1'b1, 32'd0, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_FAIL_CNT, 32'd0, 1'b1, 32'd0, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_MU, 32'd0, 1'b1, 32'h4000, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_FAIL_LIMIT, 32'd0, 1'b1, 32'd4, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_CLIP_LEVEL, 32'd0, 1'b1, 32'h7fff, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_XTAP, 32'd0, 1'b1, 32'd0, 1'b0);
      for (i = 0; i < 12; i = i + 1)
      apb_expect(1'b0, base | (FUJ_RC_COEF + 4 * i), 32'd0, 1'b1, 32'd0, 1'b0);
      apb_expect(1'b1, base | FUJ_RC_IRQ_ENABLE, 32'h0000_000f, 1'b0, 32'd0, 1'b0);
      apb_expect(1'b0, base | FUJ_RC_IRQ_ENABLE, 32'd0, 1'b1, 32'h0000_000f, 1'b0);
    end
    base = 16'h1000 * (N_CHAIN + 1);
    apb_expect(1'b0, base | FUJ_RC_CTRL, 32'd0, 1'b1, 32'd0, 1'b1);

    while (cyc < dp_rise_cyc + WINDOW) @(negedge clk_dp);

    // both ports must have opened by the end of the window
    if (s_axis_orx_tready !== 1'b1) fail("s_axis_orx_tready still low at the end");
    m_axis_tready = {N_CHAIN{1'b1}};
    traffic = 1'b0;
    repeat (4) @(negedge clk_dp);
    if (s_axis_tready !== {N_CHAIN{1'b1}}) fail("s_axis_tready still low at the end");

    $display(
        "XSTART pins fell before edge %0d, rst_dp_n rose before edge %0d, rst_obs_n after edge %0d",
        dp_assert_cyc, dp_rise_cyc, obs_rise_cyc);
    $display("XSTART %0d cycles checked after the datapath reset, %0d APB accesses",
             cyc - dp_rise_cyc - SYNC_EDGES + 1, accesses);
    $display("XSTART %0d accepted output beats with unknown data (not a check)", data_x_beats);
    if (errors == 0) begin
      $display("XSTART PASS");
      $finish;
    end
    $fatal(1, "XSTART FAIL: %0d errors", errors);
  end

  // WATCHDOG
  initial begin
    #(2170 * (RESET_CYCLES + OBS_LAG + WINDOW + 4096));
    $fatal(1, "XSTART FAIL: cycle watchdog");
  end
endmodule
