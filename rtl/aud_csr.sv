// ============================================================================
// aud_csr.sv  Register port, staged tables, counters and TIM
// ============================================================================

module aud_csr
  import aud_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,

    // APB4 slave
    input  logic                          i_psel,
    input  logic                          i_penable,
    input  logic                          i_pwrite,
    input  logic [11:0]                   i_paddr,
    input  logic [31:0]                   i_pwdata,
    input  logic [3:0]                    i_pstrb,
    input  logic [2:0]                    i_pprot,
    output logic                          o_pready,
    output logic [31:0]                   o_prdata,
    output logic                          o_pslverr,

    input  logic                          i_init_done,
    input  logic [BLOCKN_W-1:0]           i_free_blocks,

    // Configuration
    output logic                          o_enable,
    output logic [STAN_W-1:0]             o_num_sta,
    output logic [BLOCK_W-1:0]            o_headroom,
    output logic [N_RADIO-1:0][OVH_W-1:0] o_overhead,
    output ac_cfg_t [N_AC-1:0]            o_ac_cfg,
    output logic                          o_sta_wr_valid,
    output sta_wr_t                       o_sta_wr,

    // Time base
    output logic [US_W-1:0]               o_now_us,
    output logic [TS_W-1:0]               o_now_tu,

    // Station delete
    output logic                          o_del_valid,
    output logic [STA_W-1:0]              o_del_sta,
    input  logic                          i_del_done,

    // Counter events
    input  logic                          i_ing_cnt_valid,
    output logic                          o_ing_cnt_ready,
    input  cnt_evt_t                      i_ing_cnt,
    input  logic                          i_bat_cnt_valid,
    output logic                          o_bat_cnt_ready,
    input  cnt_evt_t                      i_bat_cnt,

    // TIM and events
    input  logic                          i_tim_valid,
    input  tim_evt_t                      i_tim,
    input  logic                          i_evt_invalid,
    input  logic                          i_evt_rate_err,
    input  logic [N_RADIO-1:0]            i_evt_proto_err,

    output logic                          o_irq
);

  // ==========================================================================
  // Address map
  // ==========================================================================

  localparam ac_cfg_t AC_CFG_RESET = '{
      txop_limit: TXOP_W'(64000),
      quantum: QUANTUM_W'(4000),
      lifetime: '0,
      retry_limit: RETRY_W'(7),
      alpha: '0
  };

  localparam logic [11:0] A_ID          = 12'h000;
  localparam logic [11:0] A_VERSION     = 12'h004;
  localparam logic [11:0] A_CTRL        = 12'h008;
  localparam logic [11:0] A_STATUS      = 12'h00C;
  localparam logic [11:0] A_NUM_STA     = 12'h010;
  localparam logic [11:0] A_TICK_DIV    = 12'h014;
  localparam logic [11:0] A_HEADROOM    = 12'h018;
  localparam logic [11:0] A_OVERHEAD0   = 12'h01C;
  localparam logic [11:0] A_OVERHEAD1   = 12'h020;
  localparam logic [11:0] A_OVERHEAD2   = 12'h024;
  localparam logic [11:0] A_NOW_US      = 12'h028;
  localparam logic [11:0] A_FREE_BLOCKS = 12'h02C;
  localparam logic [11:0] A_IRQ_STATUS  = 12'h030;
  localparam logic [11:0] A_IRQ_ENABLE  = 12'h034;
  localparam logic [11:0] A_AC_TXOP     = 12'h040;
  localparam logic [11:0] A_AC_QUANTUM  = 12'h044;
  localparam logic [11:0] A_AC_LIFETIME = 12'h048;
  localparam logic [11:0] A_AC_RETRY    = 12'h04C;
  localparam logic [11:0] A_AC_ALPHA    = 12'h050;
  localparam logic [11:0] A_AC_CMD      = 12'h054;
  localparam logic [11:0] A_STA_CFG     = 12'h060;
  localparam logic [11:0] A_STA_BYTES   = 12'h064;
  localparam logic [11:0] A_STA_MPDUS   = 12'h068;
  localparam logic [11:0] A_STA_WIN     = 12'h06C;
  localparam logic [11:0] A_STA_START   = 12'h070;
  localparam logic [11:0] A_STA_DUR     = 12'h074;
  localparam logic [11:0] A_STA_INT     = 12'h078;
  localparam logic [11:0] A_STA_CMD     = 12'h07C;
  localparam logic [11:0] A_CNT_CMD     = 12'h080;
  localparam logic [11:0] A_CNT_ENQ_LO  = 12'h084;
  localparam logic [11:0] A_CNT_ENQ_HI  = 12'h088;
  localparam logic [11:0] A_CNT_DROP_LO = 12'h08C;
  localparam logic [11:0] A_CNT_DROP_HI = 12'h090;
  localparam logic [11:0] A_CNT_AIR_LO  = 12'h094;
  localparam logic [11:0] A_CNT_AIR_HI  = 12'h098;
  localparam logic [11:0] A_TIM         = 12'h400;
  localparam logic [11:0] A_TIM_END     = 12'h580;

  localparam logic [31:0] ID_VALUE      = 32'h4155_4454;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

  localparam int IRQ_INIT_DONE = 0;
  localparam int IRQ_DEL_DONE  = 1;
  localparam int IRQ_INVALID   = 2;
  localparam int IRQ_RATE_ERR  = 3;
  localparam int IRQ_PROTO_ERR = 4;
  localparam int IRQ_W         = IRQ_PROTO_ERR + N_RADIO;

  localparam logic [1:0] STA_OP_COMMIT = 2'd1;
  localparam logic [1:0] STA_OP_DELETE = 2'd2;
  localparam logic [1:0] CNT_OP_SNAP   = 2'd1;
  localparam logic [1:0] CNT_OP_CLEAR  = 2'd2;

  // ==========================================================================
  // State
  // ==========================================================================

  logic                          enable_r;
  logic [STAN_W-1:0]             num_sta_r;
  logic [PRESC_W-1:0]            tick_div_r;
  logic [BLOCK_W-1:0]            headroom_r;
  logic [N_RADIO-1:0][OVH_W-1:0] overhead_r;
  logic [IRQ_W-1:0]              irq_status_r;
  logic [IRQ_W-1:0]              irq_enable_r;
  ac_cfg_t                       ac_stage_r;
  ac_cfg_t [N_AC-1:0]            ac_cfg_r;
  sta_cfg_t                      sta_stage_r;
  logic                          del_busy_r;
  logic [STA_W-1:0]              del_sta_r;
  logic                          init_seen_r;
  logic [PRESC_W-1:0]            presc_r;
  logic [US_W-1:0]               now_us_r;
  logic [N_RADIO-1:0][N_STA-1:0] tim_r;
  logic [3*CNT_W-1:0]            snapshot;
  logic                          cnt_init_done;
  logic                          ready;

  logic unused;

  assign ready  = i_init_done && cnt_init_done;
  assign unused = ^i_pprot;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic        setup;
  logic        access;
  logic        pready_r;
  logic        transfer;
  logic        wr;
  logic        rd;
  logic [11:0] addr;
  logic        aligned;
  logic        full_strobe;
  logic        is_tim;
  logic        known;
  logic        read_only;
  logic        command;
  logic        table_read;
  logic        refused;
  logic        error;

  assign setup       = i_psel && !i_penable;
  assign access      = i_psel && i_penable;
  assign transfer    = access && pready_r;
  assign addr        = i_paddr;
  assign aligned     = addr[1:0] == 2'b00;
  assign full_strobe = i_pstrb == 4'b1111;
  assign is_tim      = addr >= A_TIM && addr < A_TIM_END;

  always_comb begin
    known = 1'b1;
    case (addr)
      A_ID, A_VERSION, A_CTRL, A_STATUS, A_NUM_STA, A_TICK_DIV, A_HEADROOM,
      A_OVERHEAD0, A_OVERHEAD1, A_OVERHEAD2, A_NOW_US, A_FREE_BLOCKS,
      A_IRQ_STATUS, A_IRQ_ENABLE, A_AC_TXOP, A_AC_QUANTUM, A_AC_LIFETIME,
      A_AC_RETRY, A_AC_ALPHA, A_AC_CMD, A_STA_CFG, A_STA_BYTES, A_STA_MPDUS,
      A_STA_WIN, A_STA_START, A_STA_DUR, A_STA_INT, A_STA_CMD, A_CNT_CMD,
      A_CNT_ENQ_LO, A_CNT_ENQ_HI, A_CNT_DROP_LO, A_CNT_DROP_HI, A_CNT_AIR_LO,
      A_CNT_AIR_HI: known = 1'b1;
      default: known = is_tim;
    endcase
  end

  always_comb begin
    case (addr)
      A_ID, A_VERSION, A_STATUS, A_NOW_US, A_FREE_BLOCKS, A_CNT_ENQ_LO,
      A_CNT_ENQ_HI, A_CNT_DROP_LO, A_CNT_DROP_HI, A_CNT_AIR_LO, A_CNT_AIR_HI:
      read_only = 1'b1;
      default: read_only = is_tim;
    endcase
  end

  assign command    = addr == A_AC_CMD || addr == A_STA_CMD || addr == A_CNT_CMD;
  assign table_read = is_tim || (addr >= A_CNT_ENQ_LO && addr <= A_CNT_AIR_HI);

  // Command and value checks
  logic [1:0]         sta_op;
  logic [STA_W-1:0]   sta_sel;
  logic [1:0]         cnt_op;
  logic [AC_W-1:0]    ac_sel;
  logic               win_bad;
  logic               sta_bad;
  logic               ac_bad;
  logic               value_bad;

  assign sta_op  = i_pwdata[17:16];
  assign sta_sel = i_pwdata[STA_W-1:0];
  assign cnt_op  = i_pwdata[17:16];
  assign ac_sel  = i_pwdata[AC_W-1:0];

  always_comb begin
    win_bad = 1'b0;
    for (int t = 0; t < N_TID; t++) begin
      if (sta_stage_r.win[t*WINC_W+:WINC_W] == WIN_RSVD) win_bad = 1'b1;
    end
  end

  always_comb begin
    sta_bad = 1'b0;
    case (sta_op)
      STA_OP_COMMIT: begin
        sta_bad = {1'b0, sta_sel} >= num_sta_r
               || sta_stage_r.weight == '0
               || sta_stage_r.max_mpdus == '0
               || sta_stage_r.max_mpdus > MPDUN_W'(WIN_MAX)
               || win_bad
               || (sta_stage_r.twt_duration != '0
                   && sta_stage_r.twt_interval < sta_stage_r.twt_duration)
               || (sta_stage_r.enable && del_busy_r && del_sta_r == sta_sel);
      end
      STA_OP_DELETE: sta_bad = del_busy_r;
      default: sta_bad = 1'b1;
    endcase
  end

  always_comb begin
    case (i_pwdata[9:8])
      2'b01: ac_bad = ac_stage_r.txop_limit == '0
                   || ac_stage_r.quantum == '0
                   || ac_stage_r.retry_limit == '0;
      2'b10: ac_bad = 1'b0;
      default: ac_bad = 1'b1;
    endcase
  end

  always_comb begin
    value_bad = 1'b0;
    case (addr)
      A_NUM_STA:  value_bad = i_pwdata[31:0] == '0 || i_pwdata[31:0] > N_STA;
      A_TICK_DIV: value_bad = i_pwdata[31:0] == '0 || i_pwdata[31:0] >= (1 << PRESC_W);
      A_AC_CMD:   value_bad = ac_bad;
      A_STA_CMD:  value_bad = sta_bad;
      A_CNT_CMD:  value_bad = cnt_op != CNT_OP_SNAP && cnt_op != CNT_OP_CLEAR;
      default:    value_bad = 1'b0;
    endcase
  end

  always_comb begin
    refused = 1'b0;
    if (!known || !aligned) refused = 1'b1;
    else if (i_pwrite) begin
      refused = read_only || !full_strobe || value_bad || (command && !ready);
    end else begin
      refused = table_read && !ready;
    end
  end

  assign error = refused;
  assign wr    = transfer && i_pwrite && !error;
  assign rd    = transfer && !i_pwrite;

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [31:0] rdata;
  logic [4:0]  tim_word;
  logic [1:0]  tim_radio;

  logic [N_STA-1:0] tim_row;

  assign tim_radio = 2'((addr - A_TIM) >> 7);

  always_comb begin
    tim_row = tim_r[0];
    for (int r = 1; r < N_RADIO; r++) begin
      if (32'(tim_radio) == r) tim_row = tim_r[r];
    end
  end
  assign tim_word  = 5'((addr - A_TIM) >> 2);

  always_comb begin
    rdata = '0;
    case (addr)
      A_ID:          rdata = ID_VALUE;
      A_VERSION:     rdata = VERSION_VALUE;
      A_CTRL:        rdata = {31'd0, enable_r};
      A_STATUS:      rdata = {30'd0, del_busy_r, ready};
      A_NUM_STA:     rdata = 32'(num_sta_r);
      A_TICK_DIV:    rdata = 32'(tick_div_r);
      A_HEADROOM:    rdata = 32'(headroom_r);
      A_OVERHEAD0:   rdata = 32'(overhead_r[0]);
      A_OVERHEAD1:   rdata = 32'(overhead_r[1]);
      A_OVERHEAD2:   rdata = 32'(overhead_r[2]);
      A_NOW_US:      rdata = now_us_r;
      A_FREE_BLOCKS: rdata = 32'(i_free_blocks);
      A_IRQ_STATUS:  rdata = 32'(irq_status_r);
      A_IRQ_ENABLE:  rdata = 32'(irq_enable_r);
      A_AC_TXOP:     rdata = 32'(ac_stage_r.txop_limit);
      A_AC_QUANTUM:  rdata = 32'(ac_stage_r.quantum);
      A_AC_LIFETIME: rdata = 32'(ac_stage_r.lifetime);
      A_AC_RETRY:    rdata = 32'(ac_stage_r.retry_limit);
      A_AC_ALPHA:    rdata = 32'(ac_stage_r.alpha);
      A_STA_CFG: begin
        rdata[0]    = sta_stage_r.enable;
        rdata[3:1]  = sta_stage_r.radios;
        rdata[4]    = sta_stage_r.sleep;
        rdata[11:8] = sta_stage_r.weight;
      end
      A_STA_BYTES:   rdata = 32'(sta_stage_r.max_bytes);
      A_STA_MPDUS:   rdata = 32'(sta_stage_r.max_mpdus);
      A_STA_WIN:     rdata = 32'(sta_stage_r.win);
      A_STA_START:   rdata = sta_stage_r.twt_start;
      A_STA_DUR:     rdata = sta_stage_r.twt_duration;
      A_STA_INT:     rdata = sta_stage_r.twt_interval;
      A_CNT_ENQ_LO:  rdata = snapshot[0+:32];
      A_CNT_ENQ_HI:  rdata = 32'(snapshot[32+:CNT_W-32]);
      A_CNT_DROP_LO: rdata = snapshot[CNT_W+:32];
      A_CNT_DROP_HI: rdata = 32'(snapshot[CNT_W+32+:CNT_W-32]);
      A_CNT_AIR_LO:  rdata = snapshot[2*CNT_W+:32];
      A_CNT_AIR_HI:  rdata = 32'(snapshot[2*CNT_W+32+:CNT_W-32]);
      default: begin
        if (is_tim) rdata = tim_row[tim_word*32+:32];
      end
    endcase
  end

  // Ready from the first edge out of reset, so that no access completes while
  // the registers behind it are held in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
    end else begin
      pready_r <= 1'b1;
    end
  end

  assign o_pready  = pready_r;
  assign o_prdata  = (rd && !error) ? rdata : '0;
  assign o_pslverr = transfer && error;

  // ==========================================================================
  // Register writes
  // ==========================================================================

  logic sta_commit;
  logic sta_delete;
  logic ac_commit;
  logic ac_load;

  assign sta_commit = wr && addr == A_STA_CMD && sta_op == STA_OP_COMMIT;
  assign sta_delete = wr && addr == A_STA_CMD && sta_op == STA_OP_DELETE;
  assign ac_commit  = wr && addr == A_AC_CMD && i_pwdata[8];
  assign ac_load    = wr && addr == A_AC_CMD && i_pwdata[9];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      num_sta_r    <= STAN_W'(N_STA);
      tick_div_r   <= PRESC_W'(480);
      headroom_r   <= BLOCK_W'(64);
      overhead_r   <= {N_RADIO{OVH_W'(640)}};
      irq_enable_r <= '0;
      ac_stage_r   <= '0;
      sta_stage_r  <= '0;
    end else if (wr) begin
      case (addr)
        A_CTRL:        enable_r <= i_pwdata[0];
        A_NUM_STA:     num_sta_r <= i_pwdata[STAN_W-1:0];
        A_TICK_DIV:    tick_div_r <= i_pwdata[PRESC_W-1:0];
        A_HEADROOM:    headroom_r <= i_pwdata[BLOCK_W-1:0];
        A_OVERHEAD0:   overhead_r[0] <= i_pwdata[OVH_W-1:0];
        A_OVERHEAD1:   overhead_r[1] <= i_pwdata[OVH_W-1:0];
        A_OVERHEAD2:   overhead_r[2] <= i_pwdata[OVH_W-1:0];
        A_IRQ_ENABLE:  irq_enable_r <= i_pwdata[IRQ_W-1:0];
        A_AC_TXOP:     ac_stage_r.txop_limit <= i_pwdata[TXOP_W-1:0];
        A_AC_QUANTUM:  ac_stage_r.quantum <= i_pwdata[QUANTUM_W-1:0];
        A_AC_LIFETIME: ac_stage_r.lifetime <= i_pwdata[LIFE_W-1:0];
        A_AC_RETRY:    ac_stage_r.retry_limit <= i_pwdata[RETRY_W-1:0];
        A_AC_ALPHA:    ac_stage_r.alpha <= i_pwdata[ALPHA_W-1:0];
        A_AC_CMD:      if (ac_load) ac_stage_r <= ac_cfg_r[ac_sel];
        A_STA_CFG: begin
          sta_stage_r.enable <= i_pwdata[0];
          sta_stage_r.radios <= i_pwdata[3:1];
          sta_stage_r.sleep  <= i_pwdata[4];
          sta_stage_r.weight <= i_pwdata[11:8];
        end
        A_STA_BYTES:   sta_stage_r.max_bytes <= i_pwdata[BYTES_W-1:0];
        A_STA_MPDUS:   sta_stage_r.max_mpdus <= i_pwdata[MPDUN_W-1:0];
        A_STA_WIN:     sta_stage_r.win <= i_pwdata[N_TID*WINC_W-1:0];
        A_STA_START:   sta_stage_r.twt_start <= i_pwdata;
        A_STA_DUR:     sta_stage_r.twt_duration <= i_pwdata;
        A_STA_INT:     sta_stage_r.twt_interval <= i_pwdata;
        default: ;
      endcase
    end
  end

  // AC table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ac_cfg_r <= {N_AC{AC_CFG_RESET}};
    end else if (ac_commit) begin
      ac_cfg_r[ac_sel] <= ac_stage_r;
    end
  end

  // Station commit and delete broadcast
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sta_wr_valid <= 1'b0;
      o_sta_wr       <= '0;
      o_del_valid    <= 1'b0;
      o_del_sta      <= '0;
      del_busy_r     <= 1'b0;
      del_sta_r      <= '0;
    end else begin
      o_sta_wr_valid <= sta_commit || sta_delete;
      o_del_valid    <= sta_delete;
      if (sta_commit) begin
        o_sta_wr.sta <= sta_sel;
        o_sta_wr.cfg <= sta_stage_r;
      end else if (sta_delete) begin
        // A deleted station is left disabled in every unit
        o_sta_wr.sta <= sta_sel;
        o_sta_wr.cfg <= '0;
        o_del_sta    <= sta_sel;
      end
      if (sta_delete) begin
        del_busy_r <= 1'b1;
        del_sta_r  <= sta_sel;
      end else if (i_del_done) begin
        del_busy_r <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set                = '0;
    irq_set[IRQ_INIT_DONE] = ready && !init_seen_r;
    irq_set[IRQ_DEL_DONE]  = i_del_done;
    irq_set[IRQ_INVALID]   = i_evt_invalid;
    irq_set[IRQ_RATE_ERR]  = i_evt_rate_err;
    irq_set[IRQ_PROTO_ERR+:N_RADIO] = i_evt_proto_err;
    irq_clear = (wr && addr == A_IRQ_STATUS) ? i_pwdata[IRQ_W-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      init_seen_r  <= 1'b0;
      o_irq        <= 1'b0;
    end else begin
      // A new event wins over a clear in the same cycle
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      init_seen_r  <= init_seen_r || ready;
      o_irq        <= |(((irq_status_r & ~irq_clear) | irq_set) & irq_enable_r);
    end
  end

  // ==========================================================================
  // Time base
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presc_r  <= '0;
      now_us_r <= '0;
    end else begin
      if (presc_r + 1'b1 >= tick_div_r) begin
        presc_r  <= '0;
        now_us_r <= now_us_r + 1'b1;
      end else begin
        presc_r <= presc_r + 1'b1;
      end
    end
  end

  assign o_now_us  = now_us_r;
  assign o_now_tu  = now_us_r[10+:TS_W];

  // ==========================================================================
  // TIM bitmaps
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tim_r <= '0;
    end else if (i_tim_valid && 32'(i_tim.radio) < N_RADIO) begin
      tim_r[i_tim.radio][i_tim.sta] <= i_tim.set;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic cnt_cmd;

  // Issued in the setup phase, so the snapshot is ready for the next access
  assign cnt_cmd = setup && i_pwrite && addr == A_CNT_CMD && !refused;

  aud_csr_cnt u_cnt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd_valid (cnt_cmd),
      .i_cmd_clear (cnt_op == CNT_OP_CLEAR),
      .i_cmd_sta   (sta_sel),
      .i_cmd_ac    (i_pwdata[11:10]),
      .o_snapshot  (snapshot),
      .i_ing_valid (i_ing_cnt_valid),
      .o_ing_ready (o_ing_cnt_ready),
      .i_ing       (i_ing_cnt),
      .i_bat_valid (i_bat_cnt_valid),
      .o_bat_ready (o_bat_cnt_ready),
      .i_bat       (i_bat_cnt),
      .o_init_done (cnt_init_done)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_enable   = enable_r;
  assign o_num_sta  = num_sta_r;
  assign o_headroom = headroom_r;
  assign o_overhead = overhead_r;
  assign o_ac_cfg   = ac_cfg_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_access_follows_setup : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup |=> access);
  a_stable_in_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      setup |=> $stable(i_paddr) && $stable(i_pwrite) && $stable(i_pwdata));
  a_one_delete : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_del_valid |-> $past(!del_busy_r));
  a_done_when_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_del_done |-> del_busy_r);
  a_num_sta_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      num_sta_r != '0 && num_sta_r <= STAN_W'(N_STA));
  a_pready_reset : assert property (@(posedge i_clk) !i_rst_n |=> !o_pready);
`endif

endmodule
