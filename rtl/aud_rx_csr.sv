// ============================================================================
// aud_rx_csr.sv  Register port, commands, time base and interrupts
// ============================================================================

module aud_rx_csr
  import aud_rx_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_init_done,
    output logic o_init_done,

    // APB4 completer
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    output logic o_irq,

    // Configuration and time base
    output logic [ N_STA-1:0]             o_sta_en,
    output logic [STAN_W-1:0]             o_num_sta,
    output logic [TIME_W-1:0]             o_now,
    output logic [ N_TID-1:0][TIME_W-1:0] o_reo_timeout,
    output logic [TIME_W-1:0]             o_frag_timeout,

    // Commands
    output logic o_cmd_valid,
    input  logic i_cmd_ready,
    output cmd_t o_cmd,
    input  logic i_reo_cmd_done,
    input  logic i_frag_cmd_done,

    // Events
    input logic [N_RADIO-1:0]             i_rcv_valid,
    input logic [N_RADIO-1:0][ STA_W-1:0] i_rcv_sta,
    input logic [N_RADIO-1:0][TIDX_W-1:0] i_rcv_tidx,
    input logic                           i_bar_ignored,
    input logic                           i_rec_invalid,
    input logic                           i_dlv_valid,
    input logic [      127:0]             i_dlv_data,

    // Store occupancy
    input logic [SLOTN_W-1:0] i_free_slots,
    input logic [PAGEN_W-1:0] i_free_pages
);

  // ==========================================================================
  // Address map
  // ==========================================================================

  localparam logic [11:0] A_VERSION = 12'h000;
  localparam logic [11:0] A_STATUS = 12'h004;
  localparam logic [11:0] A_NUM_STA = 12'h008;
  localparam logic [11:0] A_TICK_DIV = 12'h00C;
  localparam logic [11:0] A_TIME = 12'h010;
  localparam logic [11:0] A_DEFRAG_TIMEOUT = 12'h014;
  localparam logic [11:0] A_SLOTS_USED = 12'h018;
  localparam logic [11:0] A_PAGES_USED = 12'h01C;
  localparam logic [11:0] A_SLOTS_PEAK = 12'h020;
  localparam logic [11:0] A_PAGES_PEAK = 12'h024;
  localparam logic [11:0] A_INVALID_COUNT = 12'h028;
  localparam logic [11:0] A_BAR_IGNORED_COUNT = 12'h02C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h030;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] A_REO_TIMEOUT = 12'h040;
  localparam logic [11:0] A_CMD_ARG = 12'h060;
  localparam logic [11:0] A_CMD = 12'h064;
  localparam logic [11:0] A_CNT_SEL = 12'h070;
  localparam logic [11:0] A_CNT = 12'h074;
  localparam logic [11:0] A_STA_EN = 12'h400;

  localparam int N_CNT = 7;
  localparam int STA_EN_WORDS = 32;
  localparam int STA_FIELD_W = 10;

  localparam logic [31:0] VERSION_VALUE = 32'h0000_0001;
  localparam logic [TICKDIV_W-1:0] TICK_DIV_RESET = TICKDIV_W'(480);
  localparam logic [TIME_W-1:0] DEFRAG_TIMEOUT_RESET = TIME_W'(10000);
  localparam logic [TIME_W-1:0] REO_TIMEOUT_RESET = TIME_W'(1000);
  localparam logic [31:0] TIMEOUT_LIMIT = 32'd32768;

  // Interrupt bits
  localparam int IRQ_INVALID = 0;
  localparam int IRQ_CMD_DONE = 1;
  localparam int IRQ_NO_SPACE = 2;
  localparam int IRQ_DEFRAG_ERROR = 3;
  localparam int IRQ_W = 4;

  // CMD_ARG fields
  localparam logic [31:0] CMD_ARG_MASK = 32'hFFF3_73FF;

  // ==========================================================================
  // State
  // ==========================================================================

  logic [    N_STA-1:0]             sta_en_r;
  logic [   STAN_W-1:0]             num_sta_r;
  logic [TICKDIV_W-1:0]             tick_div_r;
  logic [   TIME_W-1:0]             defrag_timeout_r;
  logic [    N_TID-1:0][TIME_W-1:0] reo_timeout_r;
  logic [    IRQ_W-1:0]             irq_status_r;
  logic [    IRQ_W-1:0]             irq_enable_r;
  logic [         31:0]             cmd_arg_r;
  logic [         31:0]             cnt_sel_r;
  logic [    CNT_W-1:0]             invalid_count_r;
  logic [    CNT_W-1:0]             bar_ignored_count_r;
  logic [   TIME_W-1:0]             time_r;
  logic [TICKDIV_W-1:0]             presc_r;
  logic [  SLOTN_W-1:0]             slots_used_r;
  logic [  SLOTN_W-1:0]             slots_peak_r;
  logic [  PAGEN_W-1:0]             pages_used_r;
  logic [  PAGEN_W-1:0]             pages_peak_r;
  logic                             cmd_busy_r;
  logic [    N_CNT-1:0][ CNT_W-1:0] snapshot;

  logic [    STA_W-1:0]             arg_sta;
  logic [    TID_W-1:0]             arg_tid;
  logic [    N_TID-1:0]             arg_word_r;
  logic                             arg_valid_r;

  assign arg_sta = cmd_arg_r[STA_W-1:0];
  assign arg_tid = cmd_arg_r[14:12];

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic        access;
  logic [11:0] addr;
  logic        aligned;
  logic        full_strobe;
  logic        in_reo;
  logic        in_cnt;
  logic        in_sta_en;
  logic [ 2:0] reo_index;
  logic [ 2:0] cnt_index;
  logic [ 4:0] sta_word;
  logic        known;
  logic [ 1:0] cmd_op;
  logic        arg_sta_bad;
  logic        sel_sta_bad;
  logic        cmd_refused;
  logic        sel_refused;
  logic        value_bad;
  logic        refused;

  assign access      = i_psel && i_penable;
  assign addr        = i_paddr;
  assign aligned     = addr[1:0] == 2'b00;
  assign full_strobe = i_pstrb == 4'hF;
  assign in_reo      = aligned && addr >= A_REO_TIMEOUT && addr < A_REO_TIMEOUT + 12'(4 * N_TID);
  assign in_cnt      = aligned && addr >= A_CNT && addr < A_CNT + 12'(4 * N_CNT);
  assign in_sta_en   = aligned && addr >= A_STA_EN && addr < A_STA_EN + 12'(4 * STA_EN_WORDS);
  assign reo_index   = addr[4:2];
  assign cnt_index   = 3'((addr - A_CNT) >> 2);
  assign sta_word    = addr[6:2];

  always_comb begin
    case (addr)
      A_VERSION, A_STATUS, A_NUM_STA, A_TICK_DIV, A_TIME, A_DEFRAG_TIMEOUT, A_SLOTS_USED,
      A_PAGES_USED, A_SLOTS_PEAK, A_PAGES_PEAK, A_INVALID_COUNT, A_BAR_IGNORED_COUNT,
      A_IRQ_STATUS, A_IRQ_ENABLE, A_CMD_ARG, A_CMD, A_CNT_SEL:
      known = 1'b1;
      default: known = in_reo || in_cnt || in_sta_en;
    endcase
  end

  // Station fields are 10 bits, and only a reduced build has fewer stations
  if (N_STA < (1 << STA_FIELD_W)) begin : g_sta_check
    assign arg_sta_bad = 32'(cmd_arg_r[STA_FIELD_W-1:0]) >= N_STA;
    assign sel_sta_bad = 32'(i_pwdata[STA_FIELD_W-1:0]) >= N_STA;
  end else begin : g_sta_full
    assign arg_sta_bad = 1'b0;
    assign sel_sta_bad = 1'b0;
  end

  assign cmd_op = i_pwdata[1:0];
  assign cmd_refused = cmd_busy_r || !i_init_done || cmd_op == CMD_NONE || arg_sta_bad
                    || (cmd_op == CMD_AGR_ADD && arg_word_r[arg_tid]);
  assign sel_refused = !i_init_done || i_pwdata[19:16] > 4'(N_TID) || sel_sta_bad;

  always_comb begin
    value_bad = 1'b0;
    if (in_reo) begin
      value_bad = i_pwdata >= TIMEOUT_LIMIT;
    end else begin
      case (addr)
        A_NUM_STA:        value_bad = i_pwdata > 32'(N_STA);
        A_TICK_DIV:       value_bad = i_pwdata == '0 || i_pwdata[31:TICKDIV_W] != '0;
        A_DEFRAG_TIMEOUT: value_bad = i_pwdata >= TIMEOUT_LIMIT;
        A_CMD:            value_bad = cmd_refused;
        A_CNT_SEL:        value_bad = sel_refused;
        default:          value_bad = 1'b0;
      endcase
    end
  end

  assign refused = !known || (i_pwrite && (!full_strobe || value_bad));

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic [STA_EN_WORDS-1:0][31:0] sta_en_words;
  logic [            31:0]       rdata;

  assign sta_en_words = (32 * STA_EN_WORDS)'(sta_en_r);

  always_comb begin
    rdata = '0;
    if (in_reo) begin
      rdata = 32'(reo_timeout_r[reo_index]);
    end else if (in_cnt) begin
      for (int c = 0; c < N_CNT; c++) begin
        if (cnt_index == 3'(c)) rdata = snapshot[c];
      end
    end else if (in_sta_en) begin
      rdata = sta_en_words[sta_word];
    end else begin
      case (addr)
        A_VERSION:           rdata = VERSION_VALUE;
        A_STATUS:            rdata = {30'd0, cmd_busy_r, i_init_done};
        A_NUM_STA:           rdata = 32'(num_sta_r);
        A_TICK_DIV:          rdata = 32'(tick_div_r);
        A_TIME:              rdata = 32'(time_r);
        A_DEFRAG_TIMEOUT:    rdata = 32'(defrag_timeout_r);
        A_SLOTS_USED:        rdata = 32'(slots_used_r);
        A_PAGES_USED:        rdata = 32'(pages_used_r);
        A_SLOTS_PEAK:        rdata = 32'(slots_peak_r);
        A_PAGES_PEAK:        rdata = 32'(pages_peak_r);
        A_INVALID_COUNT:     rdata = invalid_count_r;
        A_BAR_IGNORED_COUNT: rdata = bar_ignored_count_r;
        A_IRQ_STATUS:        rdata = 32'(irq_status_r);
        A_IRQ_ENABLE:        rdata = 32'(irq_enable_r);
        A_CMD_ARG:           rdata = cmd_arg_r;
        A_CNT_SEL:           rdata = cnt_sel_r;
        default:             rdata = '0;
      endcase
    end
  end

  // ==========================================================================
  // Access sequence
  // ==========================================================================

  // Every access is decoded in its first cycle and completes in the next,
  // except a command write that waits for the agreement lookup of CMD_ARG
  // and a CNT_SEL write that waits for its row copy. Writes take effect at
  // the edge that completes them.
  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_COPY = 2'd1,
    APB_DONE = 2'd2
  } apb_state_e;

  apb_state_e              apb_state_r;
  logic                    pready_r;
  logic                    pslverr_r;
  logic       [      31:0] prdata_r;
  logic                    commit_r;
  logic                    cmd_wait;
  logic                    copy_start;
  logic                    snap_req_r;
  logic       [CROW_W-1:0] snap_row_r;
  logic                    snap_ready;
  logic                    snap_done;
  logic                    wr;

  assign cmd_wait   = i_pwrite && addr == A_CMD && full_strobe && i_init_done && !arg_valid_r;
  assign copy_start = i_pwrite && addr == A_CNT_SEL && !refused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_state_r <= APB_IDLE;
      pready_r    <= 1'b0;
      pslverr_r   <= 1'b0;
      prdata_r    <= '0;
      commit_r    <= 1'b0;
      snap_req_r  <= 1'b0;
    end else begin
      case (apb_state_r)
        APB_IDLE: begin
          if (access && copy_start) begin
            apb_state_r <= APB_COPY;
            snap_req_r  <= 1'b1;
          end else if (access && !cmd_wait) begin
            apb_state_r <= APB_DONE;
            pready_r    <= 1'b1;
            pslverr_r   <= refused;
            prdata_r    <= (!i_pwrite && !refused) ? rdata : '0;
            commit_r    <= i_pwrite && !refused;
          end
        end
        APB_COPY: begin
          if (snap_ready) snap_req_r <= 1'b0;
          if (snap_done) begin
            apb_state_r <= APB_DONE;
            pready_r    <= 1'b1;
            commit_r    <= 1'b1;
          end
        end
        default: begin
          apb_state_r <= APB_IDLE;
          pready_r    <= 1'b0;
          pslverr_r   <= 1'b0;
          prdata_r    <= '0;
          commit_r    <= 1'b0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (apb_state_r == APB_IDLE) begin
      snap_row_r <= CROW_W'({i_pwdata[STA_W-1:0], 3'b000}) + CROW_W'(i_pwdata[STA_W-1:0])
                  + CROW_W'(i_pwdata[19:16]);
    end
  end

  // PREADY is held low during reset, before the first edge clears it
  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r;
  assign o_prdata  = prdata_r;
  assign wr        = commit_r && apb_state_r == APB_DONE;

  // ==========================================================================
  // Register writes
  // ==========================================================================

  logic cmd_commit;
  logic arg_commit;

  assign cmd_commit = wr && addr == A_CMD;
  assign arg_commit = wr && addr == A_CMD_ARG;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      num_sta_r        <= '0;
      tick_div_r       <= TICK_DIV_RESET;
      defrag_timeout_r <= DEFRAG_TIMEOUT_RESET;
      reo_timeout_r    <= {N_TID{REO_TIMEOUT_RESET}};
      irq_enable_r     <= '0;
      cmd_arg_r        <= '0;
      cnt_sel_r        <= '0;
    end else if (wr) begin
      if (in_reo) begin
        reo_timeout_r[reo_index] <= i_pwdata[TIME_W-1:0];
      end
      case (addr)
        A_NUM_STA:        num_sta_r <= i_pwdata[STAN_W-1:0];
        A_TICK_DIV:       tick_div_r <= i_pwdata[TICKDIV_W-1:0];
        A_DEFRAG_TIMEOUT: defrag_timeout_r <= i_pwdata[TIME_W-1:0];
        A_IRQ_ENABLE:     irq_enable_r <= i_pwdata[IRQ_W-1:0];
        A_CMD_ARG:        cmd_arg_r <= i_pwdata & CMD_ARG_MASK;
        A_CNT_SEL:        cnt_sel_r <= {12'd0, i_pwdata[19:16], 6'd0, i_pwdata[9:0]};
        default:          ;
      endcase
    end
  end

  // A station delete clears its enable with the write of CMD
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sta_en_r <= '0;
    end else if (wr && in_sta_en) begin
      for (int s = 0; s < N_STA; s++) begin
        if (sta_word == 5'(s / 32)) sta_en_r[s] <= i_pwdata[s%32];
      end
    end else if (cmd_commit && cmd_op == CMD_STA_DEL) begin
      sta_en_r[arg_sta] <= 1'b0;
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic cmd_valid_r;
  cmd_t cmd_r;
  logic reo_seen_r;
  logic frag_seen_r;
  logic reo_seen;
  logic frag_seen;
  logic cmd_finish;

  assign reo_seen   = reo_seen_r || i_reo_cmd_done;
  assign frag_seen  = frag_seen_r || i_frag_cmd_done;
  assign cmd_finish = cmd_busy_r && reo_seen && (cmd_r.op != CMD_STA_DEL || frag_seen);

  // The command is offered in the cycle after the write completes, which is
  // the cycle from which the input holds every radio back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r  <= 1'b0;
      cmd_valid_r <= 1'b0;
      reo_seen_r  <= 1'b0;
      frag_seen_r <= 1'b0;
    end else if (cmd_commit) begin
      cmd_busy_r  <= 1'b1;
      cmd_valid_r <= 1'b1;
      reo_seen_r  <= 1'b0;
      frag_seen_r <= 1'b0;
    end else begin
      if (cmd_valid_r && i_cmd_ready) cmd_valid_r <= 1'b0;
      if (cmd_finish) begin
        cmd_busy_r <= 1'b0;
      end else begin
        reo_seen_r  <= reo_seen;
        frag_seen_r <= frag_seen;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_commit) begin
      cmd_r.op  <= cmd_op_e'(cmd_op);
      cmd_r.sta <= arg_sta;
      cmd_r.tid <= arg_tid;
      cmd_r.win <= cmd_arg_r[17:16];
      cmd_r.ssn <= cmd_arg_r[31:20];
    end
  end

  assign o_cmd_valid = cmd_valid_r;
  assign o_cmd       = cmd_r;

  // ==========================================================================
  // Agreement table
  // ==========================================================================

  // One word of TID flags per station. The word of the CMD_ARG station is
  // fetched after each CMD_ARG write, so a command write finds it at hand.
  logic             agr_done_r;
  logic [STA_W-1:0] agr_sweep_r;
  logic             fetch_pend_r;
  logic [      1:0] fetch_r;
  logic             table_en;
  logic             table_we;
  logic [STA_W-1:0] table_addr;
  logic [N_TID-1:0] table_wdata;
  logic [N_TID-1:0] table_rdata;
  logic [N_TID-1:0] arg_word_nxt;
  logic             fetch_issue;

  always_comb begin
    case (cmd_op)
      CMD_AGR_ADD: arg_word_nxt = arg_word_r | (N_TID'(1) << arg_tid);
      CMD_AGR_DEL: arg_word_nxt = arg_word_r & ~(N_TID'(1) << arg_tid);
      default:     arg_word_nxt = '0;
    endcase
  end

  assign fetch_issue = agr_done_r && !cmd_commit && fetch_pend_r;

  always_comb begin
    table_en    = 1'b1;
    table_we    = 1'b1;
    table_addr  = agr_sweep_r;
    table_wdata = '0;
    if (agr_done_r) begin
      table_en    = cmd_commit || fetch_issue;
      table_we    = cmd_commit;
      table_addr  = arg_sta;
      table_wdata = arg_word_nxt;
    end
  end

  aud_ram_sp #(
      .DEPTH(N_STA),
      .WIDTH(N_TID)
  ) u_agreements (
      .i_clk  (i_clk),
      .i_en   (table_en && i_rst_n),
      .i_we   (table_we),
      .i_addr (table_addr),
      .i_wdata(table_wdata),
      .o_rdata(table_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agr_done_r   <= 1'b0;
      agr_sweep_r  <= '0;
      fetch_pend_r <= 1'b0;
      fetch_r      <= '0;
      arg_valid_r  <= 1'b0;
    end else begin
      if (!agr_done_r) begin
        agr_sweep_r <= agr_sweep_r + 1'b1;
        if (agr_sweep_r == STA_W'(N_STA - 1)) begin
          agr_done_r   <= 1'b1;
          fetch_pend_r <= 1'b1;
        end
      end
      if (arg_commit) begin
        fetch_pend_r <= 1'b1;
        fetch_r      <= '0;
        arg_valid_r  <= 1'b0;
      end else begin
        if (fetch_issue) fetch_pend_r <= 1'b0;
        fetch_r <= {fetch_r[0], fetch_issue};
        if (fetch_r[1]) arg_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_r[1]) arg_word_r <= table_rdata;
    else if (cmd_commit) arg_word_r <= arg_word_nxt;
  end

  // ==========================================================================
  // Time base
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presc_r <= '0;
      time_r  <= '0;
    end else if ({1'b0, presc_r} + 1'b1 >= {1'b0, tick_div_r}) begin
      presc_r <= '0;
      time_r  <= time_r + 1'b1;
    end else begin
      presc_r <= presc_r + 1'b1;
    end
  end

  // ==========================================================================
  // Events and interrupts
  // ==========================================================================

  dlv_t             dlv;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  assign dlv = dlv_t'(i_dlv_data);

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_INVALID]      = i_rec_invalid;
    irq_set[IRQ_CMD_DONE]     = cmd_finish;
    irq_set[IRQ_NO_SPACE]     = i_dlv_valid && dlv.status == ST_NO_SPACE;
    irq_set[IRQ_DEFRAG_ERROR] = i_dlv_valid && dlv.status == ST_DEFRAG_ERROR;
    irq_clear                 = (wr && addr == A_IRQ_STATUS) ? i_pwdata[IRQ_W-1:0] : '0;
  end

  // An event wins over a clear in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r        <= '0;
      o_irq               <= 1'b0;
      invalid_count_r     <= '0;
      bar_ignored_count_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      o_irq        <= |(irq_status_r & irq_enable_r);
      if (i_rec_invalid) invalid_count_r <= invalid_count_r + 1'b1;
      if (i_bar_ignored) bar_ignored_count_r <= bar_ignored_count_r + 1'b1;
    end
  end

  // Occupancy and peaks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_used_r <= '0;
      pages_used_r <= '0;
      slots_peak_r <= '0;
      pages_peak_r <= '0;
    end else begin
      slots_used_r <= SLOTN_W'(N_SLOT) - i_free_slots;
      pages_used_r <= PAGEN_W'(N_PAGE) - i_free_pages;
      if (wr && addr == A_SLOTS_PEAK) slots_peak_r <= slots_used_r;
      else if (slots_used_r > slots_peak_r) slots_peak_r <= slots_used_r;
      if (wr && addr == A_PAGES_PEAK) pages_peak_r <= pages_used_r;
      else if (pages_used_r > pages_peak_r) pages_peak_r <= pages_used_r;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic cnt_init_done;

  aud_rx_csr_cnt u_cnt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_init_done (cnt_init_done),
      .i_snap_valid(snap_req_r),
      .o_snap_ready(snap_ready),
      .i_snap_row  (snap_row_r),
      .o_snap_done (snap_done),
      .o_snapshot  (snapshot),
      .i_rcv_valid (i_rcv_valid),
      .i_rcv_sta   (i_rcv_sta),
      .i_rcv_tidx  (i_rcv_tidx),
      .i_dlv_valid (i_dlv_valid),
      .i_dlv_data  (dlv)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_init_done    = cnt_init_done && agr_done_r;
  assign o_sta_en       = sta_en_r;
  assign o_num_sta      = num_sta_r;
  assign o_now          = time_r;
  assign o_reo_timeout  = reo_timeout_r;
  assign o_frag_timeout = defrag_timeout_r;

  logic unused;

  assign unused = ^{i_pprot, cmd_arg_r[STA_FIELD_W-1:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable)
  else $error("aud_rx_csr: setup phase not followed by an access phase");

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
      {i_paddr, i_pwrite, i_pwdata, i_pstrb}
  ))
  else $error("aud_rx_csr: access changed before PREADY");

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready)
  else $error("aud_rx_csr: PREADY high during reset");

  a_ready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable)
  else $error("aud_rx_csr: PREADY outside an access phase");

  a_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel && !i_penable |=> !o_pready)
  else $error("aud_rx_csr: access completed without a wait state");

  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd
  ))
  else $error("aud_rx_csr: command changed before ready");

  a_cmd_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_cmd_valid
  ) |-> $past(
      o_pready && i_pwrite && i_paddr == A_CMD && !o_pslverr
  ))
  else $error("aud_rx_csr: command not offered in the cycle after its write");

  a_cmd_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> cmd_busy_r)
  else $error("aud_rx_csr: command offered while not busy");

  a_reo_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reo_cmd_done |-> cmd_busy_r && !o_cmd_valid && !reo_seen_r)
  else $error("aud_rx_csr: session pipeline done without a command");

  a_frag_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frag_cmd_done |-> cmd_busy_r && !o_cmd_valid && !frag_seen_r && cmd_r.op == CMD_STA_DEL)
  else $error("aud_rx_csr: fragment unit done without a station delete");

  a_num_sta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(num_sta_r) <= N_STA)
  else $error("aud_rx_csr: NUM_STA out of range");

  a_tick_div_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tick_div_r != '0)
  else $error("aud_rx_csr: TICK_DIV is zero");

  // A copy may wait for its issue while the counters are busy, but never
  // after it
  a_copy_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      snap_req_r && snap_ready |-> ##3 snap_done ##1 o_pready)
  else $error("aud_rx_csr: row copy took too long after its issue");
`endif

endmodule
