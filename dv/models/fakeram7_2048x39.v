// Behavioural model of the ASAP7 fakeram7_2048x39 macro for simulation of the RAM wrapper.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  reg [38:0] mem[0:2047];

  // An access reads the old word, and an idle cycle leaves the output
  // undefined, so a user that relies on held read data fails in simulation.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {39{1'bx}};
    end
  end
endmodule
