// Single-port RAM wrapper with a registered read, behavioural or built from ASAP7 fakeram tiles.
module fuj_ram_sp #(
    parameter integer DEPTH = 4096,
    parameter integer WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     rm_en_i,
    input  wire                     rm_we_i,
    input  wire [$clog2(DEPTH)-1:0] rm_addr_i,
    input  wire [        WIDTH-1:0] rm_wdata_i,
    output wire [        WIDTH-1:0] rm_rdata_o
);

  // Read data is defined only in the cycle after an enabled access. A write
  // returns the old word. The macro drives undefined data after an idle
  // cycle, so no user may rely on the read data being held.
`ifdef FUJ_ASAP7_MACROS

  // TILING
  localparam integer AW = $clog2(DEPTH);
  localparam integer TILE_AW = 11;
  localparam integer TILE_D = 1 << TILE_AW;
  localparam integer TILE_W = 39;
  localparam integer ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam integer COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam integer PAD_W = COLS * TILE_W;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  wire [     PAD_W-1:0] rm_wdata_pad;
  wire [ROWS*PAD_W-1:0] rm_rd_tiles;
  wire [   TILE_AW-1:0] rm_tile_addr;
  wire [     ROW_W-1:0] rm_row;
  reg  [     ROW_W-1:0] rm_row_q;  // row of the last access, selects the read word
  wire [     PAD_W-1:0] rm_rd_row;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign rm_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, rm_wdata_i};
    end else begin : g_nopad
      assign rm_wdata_pad = rm_wdata_i;
    end

    if (AW >= TILE_AW) begin : g_addr_full
      assign rm_tile_addr = rm_addr_i[TILE_AW-1:0];
    end else begin : g_addr_short
      assign rm_tile_addr = {{(TILE_AW - AW) {1'b0}}, rm_addr_i};
    end

    if (ROWS > 1) begin : g_rows
      assign rm_row = rm_addr_i[AW-1:TILE_AW];
    end else begin : g_one_row
      assign rm_row = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (rm_en_i) rm_row_q <= rm_row;
  end

  // TILES
  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [ROW_W-1:0] ROW_ID = row;
      wire rm_ce = rm_en_i & (rm_row == ROW_ID);

      for (col = 0; col < COLS; col = col + 1) begin : g_col
        fakeram7_2048x39 u_tile (
            .clk    (clk),
            .ce_in  (rm_ce),
            .we_in  (rm_we_i),
            .addr_in(rm_tile_addr),
            .wd_in  (rm_wdata_pad[col*TILE_W+:TILE_W]),
            .rd_out (rm_rd_tiles[row*PAD_W+col*TILE_W+:TILE_W])
        );
      end
    end
  endgenerate

  // READ SELECT
  assign rm_rd_row  = rm_rd_tiles[rm_row_q*PAD_W+:PAD_W];
  assign rm_rdata_o = rm_rd_row[WIDTH-1:0];

  generate
    if (PAD_W > WIDTH) begin : g_rd_unused
      wire rm_unused_pad = ^rm_rd_row[PAD_W-1:WIDTH];
    end
  endgenerate

`else

  // BEHAVIOURAL ARRAY
  reg [WIDTH-1:0] rm_mem[0:DEPTH-1];
  reg [WIDTH-1:0] rm_rdata_q;

  always @(posedge clk) begin
    if (rm_en_i) begin
      if (rm_we_i) rm_mem[rm_addr_i] <= rm_wdata_i;
      rm_rdata_q <= rm_mem[rm_addr_i];
    end
  end

  assign rm_rdata_o = rm_rdata_q;

`endif
endmodule
