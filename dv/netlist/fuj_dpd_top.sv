// Parameterized shell that lets the top-level benches drive the gate netlist.
module fuj_dpd_top #(
    parameter integer N_CHAIN = 8,
    parameter integer FRAME_SLOTS = 32,
    parameter integer CFR_EN = 1,
    parameter integer FIFTH_EN = 1,
    parameter integer FARROW_EN = 1
) (
    input  wire                  clk_dp,
    input  wire                  rst_dp_n,
    input  wire                  clk_obs,
    input  wire                  rst_obs_n,
    input  wire [   N_CHAIN-1:0] s_axis_tvalid,
    output wire [   N_CHAIN-1:0] s_axis_tready,
    input  wire [N_CHAIN*64-1:0] s_axis_tdata,
    output wire [   N_CHAIN-1:0] m_axis_tvalid,
    input  wire [   N_CHAIN-1:0] m_axis_tready,
    output wire [N_CHAIN*64-1:0] m_axis_tdata,
    input  wire                  s_axis_orx_tvalid,
    output wire                  s_axis_orx_tready,
    input  wire [          31:0] s_axis_orx_tdata,
    input  wire [           4:0] s_axis_orx_tuser,
    output wire                  orx_retune,
    output wire [           2:0] orx_chain,
    output wire [          15:0] orx_tune,
    output wire [          15:0] orx_settle,
    input  wire                  psel,
    input  wire                  penable,
    input  wire                  pwrite,
    input  wire [          15:0] paddr,
    input  wire [          31:0] pwdata,
    input  wire [           3:0] pstrb,
    input  wire [           2:0] pprot,
    output wire [          31:0] prdata,
    output wire                  pready,
    output wire                  pslverr,
    output wire [   N_CHAIN-1:0] irq
);

  // The netlist holds one configuration, given by the build that made it.
  initial begin
    if (N_CHAIN != `FUJ_NETLIST_N_CHAIN || FRAME_SLOTS != `FUJ_NETLIST_FRAME_SLOTS ||
        CFR_EN != `FUJ_NETLIST_CFR_EN || FIFTH_EN != `FUJ_NETLIST_FIFTH_EN ||
        FARROW_EN != `FUJ_NETLIST_FARROW_EN)
      $fatal(1, "netlist shell: bench parameters differ from the synthesized build");
  end

  fuj_dpd_top_gates u_gates (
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
endmodule
