// APB4 register file: access front, global window and read multiplexer.
module fuj_regs #(
    parameter integer N_CHAIN = 8,
    parameter integer FRAME_SLOTS = 32,
    parameter integer CFR_EN = 0,
    parameter integer FIFTH_EN = 1,
    parameter integer FARROW_EN = 1
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    rg_fwd_cfg_o,
    rg_commit_pend_o,
    rg_commit_done_i,
    rg_coef_wr_o,
    rg_coef_sb_o,
    rg_coef_bank_o,
    rg_coef_idx_o,
    rg_coef_wdata_o,
    rg_coef_rdata_i,
    rg_swap_o,
    rg_flip_pend_i,
    rg_bank_sel_i,
    rg_idle_evt_i,
    rg_stall_evt_i,
    rg_sat_evt_i,
    rg_adapt_active_i,
    rg_sw_touch_o,
    rg_rtap_change_o,
    rg_irq_o,
    rg_adapt_cfg_o,
    rg_adapt_en_o,
    rg_sb_en_o,
    rg_quar_release_o,
    rg_quarantined_i,
    rg_provisional_i,
    rg_irq_evt_i,
    rg_last_outcome_i,
    rg_fail_cnt_i,
    rg_res_power_i,
    rg_update_cnt_i,
    rg_ref_energy_i,
    rg_delay_i,
    rg_mode_o,
    rg_frame_len_o,
    rg_slot_len_o,
    rg_frame_table_o,
    rg_frame_commit_pend_o,
    rg_frame_commit_done_i,
    rg_slot_idx_i,
    rg_owner_chain_i,
    rg_owner_valid_i
);

  // verilator lint_off UNUSEDPARAM
  `include "fuj_dpd_defs.vh"
  `include "fuj_regmap.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer NSB = FUJ_NSB;
  localparam integer FRAME_LEN_W = 6;
  localparam integer SLOT_LEN_W = 17;
  localparam integer FRAME_TABLE_END_I = {20'd0, FUJ_RG_FRAME_TABLE} + 4 * FRAME_SLOTS;
  localparam [FRAME_LEN_W-1:0] FRAME_LEN_RESET = FRAME_SLOTS[FRAME_LEN_W-1:0];
  localparam [FUJ_SLOT_LEN_W-1:0] SLOT_LEN_RESET = FUJ_SLOT_LEN_DEF[FUJ_SLOT_LEN_W-1:0];
  localparam [FUJ_SLOT_LEN_W-1:0] SLOT_LEN_MIN = FUJ_SLOT_LEN_MIN[FUJ_SLOT_LEN_W-1:0];
  localparam [11:0] FRAME_TABLE_END = FRAME_TABLE_END_I[11:0];
  localparam [3:0] BUILD_N_CHAIN = N_CHAIN[3:0];
  localparam [5:0] BUILD_FRAME_SLOTS = FRAME_SLOTS[5:0];
  localparam integer FRAME_IDX_W = (FRAME_SLOTS > 32) ? 6 : (FRAME_SLOTS > 16) ? 5 :
      (FRAME_SLOTS > 8) ? 4 : (FRAME_SLOTS > 4) ? 3 : 2;
  localparam [3:0] LAST_WINDOW = N_CHAIN[3:0];
  localparam [31:0] BUILD_VALUE = {
    13'd0, FARROW_EN != 0, FIFTH_EN != 0, CFR_EN != 0, 6'd0, BUILD_FRAME_SLOTS, BUILD_N_CHAIN
  };
  localparam [1:0] READ_LAST = 2'd2;

  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [15:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;

  // CHAINS
  output wire [N_CHAIN*FUJ_FC_W-1:0] rg_fwd_cfg_o;
  output wire [N_CHAIN-1:0] rg_commit_pend_o;
  input wire [N_CHAIN-1:0] rg_commit_done_i;
  output wire [N_CHAIN-1:0] rg_coef_wr_o;
  output wire [1:0] rg_coef_sb_o;
  output wire rg_coef_bank_o;
  output wire [3:0] rg_coef_idx_o;
  output wire [31:0] rg_coef_wdata_o;
  input wire [N_CHAIN*32-1:0] rg_coef_rdata_i;
  output wire [N_CHAIN*NSB-1:0] rg_swap_o;
  input wire [N_CHAIN*NSB-1:0] rg_flip_pend_i;
  input wire [N_CHAIN*NSB-1:0] rg_bank_sel_i;
  input wire [N_CHAIN-1:0] rg_idle_evt_i;
  input wire [N_CHAIN-1:0] rg_stall_evt_i;
  input wire [N_CHAIN-1:0] rg_sat_evt_i;
  input wire [N_CHAIN-1:0] rg_adapt_active_i;
  output wire [N_CHAIN*NSB-1:0] rg_sw_touch_o;
  output wire [N_CHAIN*FUJ_NPAIR-1:0] rg_rtap_change_o;
  output wire [N_CHAIN-1:0] rg_irq_o;

  // SCHEDULER, PER CHAIN
  output wire [N_CHAIN*FUJ_AC_W-1:0] rg_adapt_cfg_o;
  output wire [N_CHAIN-1:0] rg_adapt_en_o;
  output wire [N_CHAIN*NSB-1:0] rg_sb_en_o;
  output wire [N_CHAIN-1:0] rg_quar_release_o;
  input wire [N_CHAIN-1:0] rg_quarantined_i;
  input wire [N_CHAIN*NSB-1:0] rg_provisional_i;
  input wire [N_CHAIN*FUJ_IRQ_W-1:0] rg_irq_evt_i;
  input wire [N_CHAIN*FUJ_LAST_OUTCOME_W-1:0] rg_last_outcome_i;
  input wire [N_CHAIN*FUJ_FAIL_CNT_W-1:0] rg_fail_cnt_i;
  input wire [N_CHAIN*NSB*FUJ_RES_W-1:0] rg_res_power_i;
  input wire [N_CHAIN*NSB*FUJ_UPDATE_CNT_W-1:0] rg_update_cnt_i;
  input wire [N_CHAIN*NSB*FUJ_RES_W-1:0] rg_ref_energy_i;
  input wire [N_CHAIN*NSB*FUJ_DELAY_W-1:0] rg_delay_i;

  // SCHEDULER, FRAME
  output wire rg_mode_o;
  output wire [FRAME_LEN_W-1:0] rg_frame_len_o;
  output wire [SLOT_LEN_W-1:0] rg_slot_len_o;
  output wire [FRAME_SLOTS*FUJ_FRAME_ENTRY_W-1:0] rg_frame_table_o;
  output wire rg_frame_commit_pend_o;
  input wire rg_frame_commit_done_i;
  input wire [FUJ_SLOT_IDX_W-1:0] rg_slot_idx_i;
  input wire [2:0] rg_owner_chain_i;
  input wire rg_owner_valid_i;

  integer k;  // capture loop
  integer t;  // frame table reset
  integer lv;  // level vectors
  integer ro;  // read OR
  genvar c;

  // RESET RELEASE
  // pready stays low until the first edge after reset. A write that waited through the
  // datapath reset completes one cycle after the release, and a read three cycles after
  // it, because its two wait states start in the cycle after the release.
  reg alive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ACCESS CAPTURE
  // The address, data and strobes are taken in the setup phase, so the access phase decodes flops.
  reg ap_write_q;
  reg [11:2] ap_off_q;
  reg [31:0] ap_data_q;
  reg [3:0] ap_strb_q;
  reg ap_glob_q;
  reg ap_nowin_q;
  reg [N_CHAIN-1:0] ap_chain_q;

  wire ap_load = psel & (~penable | ~alive_q);
  wire [3:0] paddr_win = paddr[15:12];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_write_q <= 1'b0;
      ap_off_q   <= 10'd0;
      ap_data_q  <= 32'd0;
      ap_strb_q  <= 4'd0;
      ap_glob_q  <= 1'b0;
      ap_nowin_q <= 1'b0;
      ap_chain_q <= {N_CHAIN{1'b0}};
    end else if (ap_load) begin
      ap_write_q <= pwrite;
      ap_off_q   <= paddr[11:2];
      ap_data_q  <= pwdata;
      ap_strb_q  <= pstrb;
      ap_glob_q  <= paddr_win == 4'd0;
      ap_nowin_q <= paddr_win > LAST_WINDOW;
      for (k = 0; k < N_CHAIN; k = k + 1) begin
        ap_chain_q[k] <= paddr_win == k[3:0] + 4'd1;
      end
    end
  end

  wire [11:0] ap_off = {ap_off_q, 2'b00};

  // HANDSHAKE
  reg [1:0] rd_cnt_q;
  reg rd_err_s1_q;
  reg [31:0] prdata_q;

  wire wr_done = alive_q & psel & penable & pwrite;
  wire rd_act = alive_q & psel & penable & ~pwrite;
  wire rd_first = rd_act & (rd_cnt_q == 2'd0);
  wire rd_second = rd_act & (rd_cnt_q == 2'd1);
  wire rd_done = rd_act & (rd_cnt_q == READ_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cnt_q <= 2'd0;
    end else if (~rd_act | rd_done) begin
      rd_cnt_q <= 2'd0;
    end else begin
      rd_cnt_q <= rd_cnt_q + 2'd1;
    end
  end

  // GLOBAL WINDOW
  reg mode_q;
  reg [FRAME_LEN_W-1:0] frame_len_q;
  reg [FUJ_SLOT_LEN_W-1:0] slot_len_q;
  reg [FUJ_FRAME_ENTRY_W-1:0] frame_table_q[0:FRAME_SLOTS-1];
  reg frame_commit_pend_q;

  // FRAME_TABLE starts on a 256-byte boundary
  wire [FRAME_IDX_W-1:0] frame_idx = ap_off[FRAME_IDX_W+1:2];

  wire hit_id = ap_off == FUJ_RG_ID;
  wire hit_build = ap_off == FUJ_RG_BUILD;
  wire hit_mode = ap_off == FUJ_RG_MODE;
  wire hit_frame_len = ap_off == FUJ_RG_FRAME_LEN;
  wire hit_slot_len = ap_off == FUJ_RG_SLOT_LEN;
  wire hit_frame_commit = ap_off == FUJ_RG_FRAME_COMMIT;
  wire hit_sched_status = ap_off == FUJ_RG_SCHED_STATUS;
  wire hit_quar_status = ap_off == FUJ_RG_QUAR_STATUS;
  wire hit_irq_summary = ap_off == FUJ_RG_IRQ_SUMMARY;
  wire hit_frame_table = (ap_off >= FUJ_RG_FRAME_TABLE) && (ap_off < FRAME_TABLE_END);

  wire glob_mapped = hit_id | hit_build | hit_mode | hit_frame_len | hit_slot_len
      | hit_frame_commit | hit_sched_status | hit_quar_status | hit_irq_summary | hit_frame_table;
  wire glob_ro = hit_id | hit_build | hit_sched_status | hit_quar_status | hit_irq_summary;

  wire [FRAME_LEN_W-1:0] frame_len_field = ap_strb_q[0] ? ap_data_q[FRAME_LEN_W-1:0] : frame_len_q;
  wire [FUJ_SLOT_LEN_W-1:0] slot_len_field = {
    ap_strb_q[1] ? ap_data_q[15:8] : slot_len_q[15:8],
    ap_strb_q[0] ? ap_data_q[7:0] : slot_len_q[7:0]
  };
  wire frame_len_bad = (frame_len_field == 6'd0) | (frame_len_field > FRAME_LEN_RESET);
  wire glob_range_bad = (hit_frame_len & frame_len_bad)
      | (hit_slot_len & (slot_len_field < SLOT_LEN_MIN));

  wire glob_bad = ~glob_mapped | (ap_write_q & (glob_ro | glob_range_bad));
  wire glob_wr = wr_done & ap_glob_q & ~glob_bad;
  wire frame_commit_set = glob_wr & hit_frame_commit & ap_strb_q[0] & ap_data_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= 1'b0;
      frame_len_q <= FRAME_LEN_RESET;
      slot_len_q <= SLOT_LEN_RESET;
      for (t = 0; t < FRAME_SLOTS; t = t + 1) begin
        frame_table_q[t] <= {FUJ_FRAME_ENTRY_W{1'b0}};
      end
    end else if (glob_wr) begin
      if (hit_mode & ap_strb_q[0]) begin
        mode_q <= ap_data_q[0];
      end
      if (hit_frame_len) begin
        frame_len_q <= frame_len_field;
      end
      if (hit_slot_len) begin
        slot_len_q <= slot_len_field;
      end
      if (hit_frame_table & ap_strb_q[0]) begin
        frame_table_q[frame_idx] <= ap_data_q[FUJ_FRAME_ENTRY_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_commit_pend_q <= 1'b0;
    end else begin
      frame_commit_pend_q <= frame_commit_set | (frame_commit_pend_q & ~rg_frame_commit_done_i);
    end
  end

  assign rg_mode_o = mode_q;
  assign rg_frame_len_o = frame_len_q;
  assign rg_slot_len_o = {{(SLOT_LEN_W - FUJ_SLOT_LEN_W) {1'b0}}, slot_len_q};
  assign rg_frame_commit_pend_o = frame_commit_pend_q;
  generate
    for (c = 0; c < FRAME_SLOTS; c = c + 1) begin : g_frame_table
      assign rg_frame_table_o[FUJ_FRAME_ENTRY_W*c+:FUJ_FRAME_ENTRY_W] = frame_table_q[c];
    end
  endgenerate

  reg [31:0] glob_value;
  reg [ 7:0] quar_levels;
  reg [ 7:0] irq_levels;

  always @* begin
    quar_levels = 8'd0;
    irq_levels  = 8'd0;
    for (lv = 0; lv < N_CHAIN; lv = lv + 1) begin
      quar_levels[lv] = rg_quarantined_i[lv];
      irq_levels[lv]  = rg_irq_o[lv];
    end
  end

  always @* begin
    glob_value = 32'd0;
    case (ap_off)
      FUJ_RG_ID: glob_value = FUJ_RM_ID_VALUE;
      FUJ_RG_BUILD: glob_value = BUILD_VALUE;
      FUJ_RG_MODE: glob_value = {31'd0, mode_q};
      FUJ_RG_FRAME_LEN: glob_value = {26'd0, frame_len_q};
      FUJ_RG_SLOT_LEN: glob_value = {16'd0, slot_len_q};
      FUJ_RG_SCHED_STATUS:
      glob_value = {
        12'd0, rg_owner_valid_i, rg_owner_chain_i, 3'd0, rg_slot_idx_i, 7'd0, frame_commit_pend_q
      };
      FUJ_RG_QUAR_STATUS: glob_value = {24'd0, quar_levels};
      FUJ_RG_IRQ_SUMMARY: glob_value = {24'd0, irq_levels};
      default: glob_value = 32'd0;
    endcase
    if (hit_frame_table) begin
      glob_value = {28'd0, frame_table_q[frame_idx]};
    end
  end

  reg [31:0] glob_rdata_s1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glob_rdata_s1_q <= 32'd0;
    end else if (rd_first) begin
      glob_rdata_s1_q <= (ap_glob_q & ~glob_bad) ? glob_value : 32'd0;
    end
  end

  // CHAIN WINDOWS
  wire [N_CHAIN-1:0] chain_err;
  wire [N_CHAIN*32-1:0] chain_rdata_s1;

  generate
    for (c = 0; c < N_CHAIN; c = c + 1) begin : g_chain
      fuj_regs_chain #(
          .CFR_EN  (CFR_EN),
          .FIFTH_EN(FIFTH_EN)
      ) u_chain (
          .clk              (clk),
          .rst_n            (rst_n),
          .rc_sel_i         (ap_chain_q[c]),
          .rc_write_i       (ap_write_q),
          .rc_off_i         (ap_off),
          .rc_wdata_i       (ap_data_q),
          .rc_strb_i        (ap_strb_q),
          .rc_wr_done_i     (wr_done),
          .rc_rd_first_i    (rd_first),
          .rc_err_o         (chain_err[c]),
          .rc_rdata_s1_o    (chain_rdata_s1[32*c+:32]),
          .rc_fwd_cfg_o     (rg_fwd_cfg_o[FUJ_FC_W*c+:FUJ_FC_W]),
          .rc_adapt_cfg_o   (rg_adapt_cfg_o[FUJ_AC_W*c+:FUJ_AC_W]),
          .rc_commit_pend_o (rg_commit_pend_o[c]),
          .rc_commit_done_i (rg_commit_done_i[c]),
          .rc_coef_wr_o     (rg_coef_wr_o[c]),
          .rc_coef_rdata_i  (rg_coef_rdata_i[32*c+:32]),
          .rc_swap_o        (rg_swap_o[NSB*c+:NSB]),
          .rc_flip_pend_i   (rg_flip_pend_i[NSB*c+:NSB]),
          .rc_bank_sel_i    (rg_bank_sel_i[NSB*c+:NSB]),
          .rc_idle_evt_i    (rg_idle_evt_i[c]),
          .rc_stall_evt_i   (rg_stall_evt_i[c]),
          .rc_sat_evt_i     (rg_sat_evt_i[c]),
          .rc_adapt_active_i(rg_adapt_active_i[c]),
          .rc_sw_touch_o    (rg_sw_touch_o[NSB*c+:NSB]),
          .rc_rtap_change_o (rg_rtap_change_o[FUJ_NPAIR*c+:FUJ_NPAIR]),
          .rc_irq_o         (rg_irq_o[c]),
          .rc_adapt_en_o    (rg_adapt_en_o[c]),
          .rc_sb_en_o       (rg_sb_en_o[NSB*c+:NSB]),
          .rc_quar_release_o(rg_quar_release_o[c]),
          .rc_quarantined_i (rg_quarantined_i[c]),
          .rc_provisional_i (rg_provisional_i[NSB*c+:NSB]),
          .rc_irq_evt_i     (rg_irq_evt_i[FUJ_IRQ_W*c+:FUJ_IRQ_W]),
          .rc_last_outcome_i(rg_last_outcome_i[FUJ_LAST_OUTCOME_W*c+:FUJ_LAST_OUTCOME_W]),
          .rc_fail_cnt_i    (rg_fail_cnt_i[FUJ_FAIL_CNT_W*c+:FUJ_FAIL_CNT_W]),
          .rc_res_power_i   (rg_res_power_i[NSB*FUJ_RES_W*c+:NSB*FUJ_RES_W]),
          .rc_update_cnt_i  (rg_update_cnt_i[NSB*FUJ_UPDATE_CNT_W*c+:NSB*FUJ_UPDATE_CNT_W]),
          .rc_ref_energy_i  (rg_ref_energy_i[NSB*FUJ_RES_W*c+:NSB*FUJ_RES_W]),
          .rc_delay_i       (rg_delay_i[NSB*FUJ_DELAY_W*c+:NSB*FUJ_DELAY_W])
      );
    end
  endgenerate

  // The captured address is also the coefficient address, stable for the whole access.
  assign rg_coef_sb_o = ap_off[8:7];
  assign rg_coef_bank_o = ap_off[6];
  assign rg_coef_idx_o = ap_off[5:2];
  assign rg_coef_wdata_o = ap_data_q;

  // ERRORS
  wire access_err = ap_nowin_q | (ap_glob_q & glob_bad) | (|chain_err);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_err_s1_q <= 1'b0;
    end else if (rd_first) begin
      rd_err_s1_q <= access_err;
    end
  end

  // SECOND READ STAGE
  reg [31:0] rd_or;

  always @* begin
    rd_or = glob_rdata_s1_q;
    for (ro = 0; ro < N_CHAIN; ro = ro + 1) begin
      rd_or = rd_or | chain_rdata_s1[32*ro+:32];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata_q <= 32'd0;
    end else if (rd_second) begin
      prdata_q <= rd_or;
    end
  end

  // APB OUTPUTS
  assign pready  = wr_done | rd_done;
  assign pslverr = (wr_done & access_err) | (rd_done & rd_err_s1_q);
  assign prdata  = prdata_q;

  wire unused_inputs = ^{pprot, paddr[1:0]};

endmodule
