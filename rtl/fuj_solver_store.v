// Working store of the solver, flops with two read ports and one write port.
module fuj_solver_store (
    clk,
    st_we_i,
    st_widx_i,
    st_wdata_i,
    st_ridx_a_i,
    st_rdata_a_o,
    st_ridx_b_i,
    st_rdata_b_o
);

  parameter integer DEPTH = 92;
  parameter integer AW = 7;
  parameter integer DW = 74;

  input wire clk;
  input wire st_we_i;
  input wire [AW-1:0] st_widx_i;
  input wire [DW-1:0] st_wdata_i;
  input wire [AW-1:0] st_ridx_a_i;
  output wire [DW-1:0] st_rdata_a_o;
  input wire [AW-1:0] st_ridx_b_i;
  output wire [DW-1:0] st_rdata_b_o;

  // ENTRIES
  // Every entry is written by the schedule before it is read, so the
  // entries carry no reset.
  wire [DW-1:0] st_word[0:DEPTH-1];

  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      reg [DW-1:0] st_q;
      always @(posedge clk) begin
        if (st_we_i && st_widx_i == g[AW-1:0]) st_q <= st_wdata_i;
      end
      assign st_word[g] = st_q;
    end
  endgenerate

  // READ PORTS
  assign st_rdata_a_o = (st_ridx_a_i < DEPTH[AW-1:0]) ? st_word[st_ridx_a_i] : {DW{1'b0}};
  assign st_rdata_b_o = (st_ridx_b_i < DEPTH[AW-1:0]) ? st_word[st_ridx_b_i] : {DW{1'b0}};

endmodule
