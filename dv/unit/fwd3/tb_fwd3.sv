// Unit testbench of fuj_fwd_path: replays a stimulus file and logs every cycle.
module tb_fwd3;
  `include "fuj_dpd_defs.vh"

  parameter integer FIFTH_EN = 1;
  localparam integer WATCHDOG = 200000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg adv = 1'b0;
  reg [FUJ_BEAT_W-1:0] beat = '0;
  reg even = 1'b0;
  reg [FUJ_NPAIR-1:0] restart = '0;
  reg [FUJ_NSB-1:0] sel = '0;
  reg [FUJ_FC_W-1:0] cfg = '0;
  reg [FUJ_NSB*FUJ_BANK_W-1:0] bank0 = '0;
  reg [FUJ_NSB*FUJ_BANK_W-1:0] bank1 = '0;
  wire [FUJ_BEAT_W-1:0] beat_out;
  wire sat_out;

  fuj_fwd_path #(
      .FIFTH_EN(FIFTH_EN)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adv          (adv),
      .fp_beat_i    (beat),
      .fp_even_i    (even),
      .fp_restart_i (restart),
      .fp_bank_sel_i(sel),
      .fp_cfg_i     (cfg),
      .fp_bank0_i   (bank0),
      .fp_bank1_i   (bank1),
      .fp_x_o       (),
      .fp_beat_o    (beat_out),
      .fp_sat_o     (sat_out)
  );

  always #5 clk = ~clk;

  integer fin;
  integer fout;
  integer cycle;
  integer n;
  integer rst_left;
  integer sb;
  integer bk;
  integer idx;
  reg [8*256-1:0] stim_name;
  reg [8*256-1:0] log_name;
  reg [8*8-1:0] kind;
  reg [FUJ_FC_W-1:0] cfg_word;
  reg [31:0] coef;
  reg [63:0] beat_word;
  integer a_adv;
  integer a_even;
  integer a_restart;
  integer a_sel;
  reg done;
  reg dbg;

  // Reads C, K and R lines up to the next T line and applies the T line.
  task automatic next_cycle;
    reg got;
    begin
      got = 1'b0;
      while (!got) begin
        if ($feof(fin)) begin
          done = 1'b1;
          got  = 1'b1;
        end else begin
          n = $fscanf(fin, "%s", kind);
          if (n != 1) begin
            done = 1'b1;
            got  = 1'b1;
          end else if (kind == "C") begin
            n   = $fscanf(fin, "%h", cfg_word);
            cfg = cfg_word;
            $fdisplay(fout, "C %0d %0h", cycle, cfg_word);
          end else if (kind == "K") begin
            n = $fscanf(fin, "%d %d %d %h", sb, bk, idx, coef);
            // word 12 of a bank is its shift E
            if (idx == FUJ_NCOEF) begin
              if (bk == 0) bank0[sb*FUJ_BANK_W+FUJ_BANK_EXP+:FUJ_EXP_W] = coef[FUJ_EXP_W-1:0];
              else bank1[sb*FUJ_BANK_W+FUJ_BANK_EXP+:FUJ_EXP_W] = coef[FUJ_EXP_W-1:0];
            end else if (bk == 0) bank0[sb*FUJ_BANK_W+idx*FUJ_COEF_W+:FUJ_COEF_W] = coef;
            else bank1[sb*FUJ_BANK_W+idx*FUJ_COEF_W+:FUJ_COEF_W] = coef;
            $fdisplay(fout, "K %0d %0d %0d %0d %0h", cycle, sb, bk, idx, coef);
          end else if (kind == "R") begin
            n = $fscanf(fin, "%d", rst_left);
            rst_n = 1'b0;
            adv = 1'b0;
            got = 1'b1;
          end else if (kind == "T") begin
            n = $fscanf(fin, "%d %h %d %d %h", a_adv, beat_word, a_even, a_restart, a_sel);
            if (n != 5) $fatal(1, "bad T line before cycle %0d", cycle);
            adv = a_adv[0];
            beat = beat_word;
            even = a_even[0];
            restart = a_restart[FUJ_NPAIR-1:0];
            sel = a_sel[FUJ_NSB-1:0];
            got = 1'b1;
          end else begin
            $fatal(1, "unknown stimulus line %0s", kind);
          end
        end
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "+stim= missing");
    if (!$value$plusargs("log=%s", log_name)) $fatal(1, "+log= missing");
    fin  = $fopen(stim_name, "r");
    fout = $fopen(log_name, "w");
    if (fin == 0 || fout == 0) $fatal(1, "cannot open stimulus or log");
    $fdisplay(fout, "F %0d", FIFTH_EN);
    if (!$value$plusargs("debug=%d", dbg)) dbg = 1'b0;
    cycle = 0;
    rst_left = 0;
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      if (rst_left > 0) begin
        rst_left = rst_left - 1;
        if (rst_left == 0) rst_n = 1'b1;
      end
      if (rst_left == 0) next_cycle();
      if (!done && dbg) begin
        $fdisplay(fout, "D %0d %024h %0d %08h %0d %016h %016h %06h", cycle, dut.g_pair[0].y,
                  dut.g_pair[0].y_upper, dut.fp_z[31:0], dut.fp_z_upper[0],
                  dut.u_interp_comb.g_pair[0].w_l, dut.u_interp_comb.g_pair[0].w_u,
                  dut.g_pair[0].k);
      end
      if (!done) begin
        $fdisplay(fout, "T %0d %0d %0d %016h %0d %0d %0h %016h %0d", cycle, !rst_n, adv, beat,
                  even, restart, sel, beat_out, sat_out);
      end
      cycle = cycle + 1;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: stimulus longer than %0d cycles", WATCHDOG);
    end
    $fclose(fout);
    $display("tb_fwd3: %0d cycles replayed", cycle);
    $finish;
  end

endmodule
