// ============================================================================
// aud_rx_cover.sv  Cover points of the test plan on aud_rx_top
// ============================================================================

module aud_rx_cover (
    input logic i_clk,
    input logic i_rst_n,

    // Receive input and query, per radio
    input logic [2:0]        i_rx_tvalid,
    input logic [2:0]        i_rx_tready,
    input logic [2:0][127:0] i_rx_tdata,
    input logic [2:0]        i_qry_valid,
    input logic [2:0]        i_qry_ready,

    // BlockAck answer, per radio
    input logic [2:0]       i_ans_tvalid,
    input logic [2:0]       i_ans_tready,
    input logic [2:0][63:0] i_ans_tdata,
    input logic [2:0]       i_ans_tlast,

    // Delivery
    input logic         i_dlv_tvalid,
    input logic         i_dlv_tready,
    input logic [127:0] i_dlv_tdata,

    // Register port and interrupt
    input logic        i_psel,
    input logic        i_penable,
    input logic        i_pwrite,
    input logic [11:0] i_paddr,
    input logic [31:0] i_pwdata,
    input logic [ 3:0] i_pstrb,
    input logic        i_pready,
    input logic [31:0] i_prdata,
    input logic        i_pslverr,
    input logic        i_irq
);

  localparam int          N_RADIO          = 3;
  localparam logic [ 2:0] RUN_BEATS        = 3'd4;
  localparam logic [ 6:0] STALL_CYCLES     = 7'd100;
  localparam logic [ 2:0] CMD_CYCLES       = 3'd4;

  // Register offsets and STATUS bits
  localparam logic [11:0] ADDR_STATUS      = 12'h004;
  localparam logic [11:0] ADDR_CMD         = 12'h064;
  localparam logic [11:0] ADDR_CNT_SEL     = 12'h070;
  localparam int          STATUS_INIT_DONE = 0;
  localparam int          STATUS_CMD_BUSY  = 1;

  // Delivery status codes
  localparam logic [ 2:0] ST_DELIVERED     = 3'd0;
  localparam logic [ 2:0] ST_DUPLICATE     = 3'd1;
  localparam logic [ 2:0] ST_OLD           = 3'd2;
  localparam logic [ 2:0] ST_NO_SPACE      = 3'd3;
  localparam logic [ 2:0] ST_DEFRAG_ERROR  = 3'd4;
  localparam logic [ 2:0] ST_FLUSHED       = 3'd5;
  localparam logic [ 2:0] ST_INVALID       = 3'd6;

  localparam logic [ 1:0] ANS_NO_CONTEXT   = 2'd1;

  typedef struct packed {
    logic [39:0] addr;
    logic [21:0] reserved;
    logic [11:0] skip;
    logic [1:0]  radio;
    logic [2:0]  status;
    logic [13:0] len;
    logic        last;
    logic        first;
    logic        retry;
    logic        more;
    logic        mgmt;
    logic        qos;
    logic [2:0]  tid;
    logic [9:0]  sta;
    logic [3:0]  fn;
    logic [11:0] sn;
  } delivery_t;

  // ==========================================================================
  // Port events
  // ==========================================================================

  delivery_t  dlv;
  logic       dlv_take;
  logic       dlv_stalled;
  logic [2:0] rx_take;
  logic [2:0] rx_waiting;
  logic [2:0] qry_take;
  logic [2:0] ans_take;

  assign dlv         = delivery_t'(i_dlv_tdata);
  assign dlv_take    = i_dlv_tvalid && i_dlv_tready;
  assign dlv_stalled = i_dlv_tvalid && !i_dlv_tready;
  assign rx_take     = i_rx_tvalid & i_rx_tready;
  assign rx_waiting  = i_rx_tvalid & ~i_rx_tready;
  assign qry_take    = i_qry_valid & i_qry_ready;
  assign ans_take    = i_ans_tvalid & i_ans_tready;

  // Register accesses
  logic apb_done;
  logic apb_write;
  logic apb_full;
  logic apb_listed;
  logic cmd_write;
  logic status_read;

  function automatic logic listed(input logic [11:0] addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    return addr <= 12'h034 || (addr >= 12'h040 && addr <= 12'h064)
        || (addr >= 12'h070 && addr <= 12'h08C) || (addr >= 12'h400 && addr <= 12'h47C);
  endfunction

  assign apb_done    = i_psel && i_penable && i_pready;
  assign apb_write   = apb_done && i_pwrite;
  assign apb_full    = i_pstrb == 4'hF;
  assign apb_listed  = listed(i_paddr);
  assign cmd_write   = apb_write && i_paddr == ADDR_CMD;
  assign status_read = apb_done && !i_pwrite && i_paddr == ADDR_STATUS && !i_pslverr;

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  // Cleared from time zero rather than by the reset, because a reset under
  // traffic is itself an event and a run may start from random values.
  /* verilator lint_off PROCASSINIT */
  logic       running       = 1'b0;
  logic       hit_reset_dlv = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic       sweeping;
  logic       cmd_pending;
  logic [2:0] cmd_cycles;
  logic       record_seen;
  logic       irq_seen;
  logic [6:0] stall_cycles;

  // Release run and sequence number wrap
  logic [12:0] run_session;
  logic [11:0] run_sn;
  logic [ 2:0] run_length;
  logic        wrap_armed;
  logic [12:0] wrap_session;

  // Answer decoding
  logic [N_RADIO-1:0]      ans_header;
  logic [N_RADIO-1:0][1:0] ans_size;
  logic [N_RADIO-1:0][4:0] ans_beats;

  logic [12:0] dlv_session;
  logic        dlv_whole;
  logic        run_next;

  assign dlv_session = {dlv.sta, dlv.tid};
  assign dlv_whole   = dlv.status == ST_DELIVERED && dlv.qos && dlv.first && dlv.last;
  assign run_next    = dlv_whole && run_length != 0 && dlv_session == run_session
      && dlv.sn == run_sn + 12'd1;

  always_ff @(posedge i_clk) begin
    running <= i_rst_n;

    if (!i_rst_n) begin
      sweeping     <= 1'b1;
      cmd_pending  <= 1'b0;
      cmd_cycles   <= '0;
      record_seen  <= 1'b0;
      irq_seen     <= 1'b0;
      stall_cycles <= '0;
      run_length   <= '0;
      wrap_armed   <= 1'b0;
      ans_header   <= '1;
    end else begin
      irq_seen <= i_irq;

      // Reset sweep, over once a port opens or INIT_DONE reads 1
      if (|i_rx_tready || |i_qry_ready || (status_read && i_prdata[STATUS_INIT_DONE])) begin
        sweeping <= 1'b0;
      end

      // Command in progress, cleared when STATUS shows it done
      if (cmd_write && !i_pslverr) begin
        cmd_pending <= 1'b1;
        cmd_cycles  <= CMD_CYCLES;
      end else begin
        if (status_read && !i_prdata[STATUS_CMD_BUSY]) cmd_pending <= 1'b0;
        if (cmd_cycles != 0) cmd_cycles <= cmd_cycles - 3'd1;
      end

      if (|rx_take) record_seen <= 1'b1;

      if (!dlv_stalled) stall_cycles <= '0;
      else if (stall_cycles != '1) stall_cycles <= stall_cycles + 7'd1;

      // Delivered runs of one session
      if (dlv_take) begin
        if (run_next) begin
          if (run_length != RUN_BEATS) run_length <= run_length + 3'd1;
        end else begin
          run_length <= {2'b00, dlv_whole};
        end
        run_session <= dlv_session;
        run_sn      <= dlv.sn;
      end

      if (dlv_take && dlv.status == ST_DELIVERED && dlv.qos) begin
        if (dlv_session == wrap_session) wrap_armed <= 1'b0;
        if (dlv.sn == 12'hFFF) begin
          wrap_armed   <= 1'b1;
          wrap_session <= dlv_session;
        end
      end

      // Answer header and bitmap beats
      for (int r = 0; r < N_RADIO; r++) begin
        if (ans_take[r]) begin
          if (ans_header[r]) begin
            ans_size[r]  <= i_ans_tdata[r][14:13];
            ans_beats[r] <= '0;
          end else begin
            ans_beats[r] <= ans_beats[r] + 5'd1;
          end
          ans_header[r] <= i_ans_tlast[r];
        end
      end
    end
  end

  // ==========================================================================
  // Cover events
  // ==========================================================================

  logic [6:0] now_status;
  logic [3:0] now_kind;
  logic [3:0] now_size;
  logic       now_no_context;
  logic       now_late_bits;
  logic       now_answer_done;

  always_comb begin
    now_status = '0;
    for (int s = 0; s < 7; s++) now_status[s] = dlv_take && dlv.status == s[2:0];

    now_kind = '0;
    for (int r = 0; r < N_RADIO; r++) begin
      for (int k = 0; k < 4; k++) begin
        now_kind[k] = now_kind[k] || (rx_take[r] && i_rx_tdata[r][34:33] == k[1:0]);
      end
    end

    now_size        = '0;
    now_no_context  = 1'b0;
    now_late_bits   = 1'b0;
    now_answer_done = 1'b0;
    for (int r = 0; r < N_RADIO; r++) begin
      if (ans_take[r] && ans_header[r]) begin
        now_no_context = now_no_context || i_ans_tdata[r][29:28] == ANS_NO_CONTEXT;
      end
      if (ans_take[r] && !ans_header[r]) begin
        now_late_bits = now_late_bits || (ans_beats[r] != 0 && i_ans_tdata[r] != '0);
        if (i_ans_tlast[r]) begin
          now_size[ans_size[r]] = 1'b1;
          now_answer_done = 1'b1;
        end
      end
    end
  end

  logic [6:0] hit_status;
  logic       hit_first_only;
  logic       hit_skip;
  logic       hit_skip_flushed;
  logic       hit_run;
  logic       hit_wrap;
  logic [3:0] hit_size;
  logic       hit_no_context;
  logic       hit_late_bits;
  logic       hit_qry_record;
  logic       hit_three_radios;
  logic       hit_stall_answer;
  logic [3:0] hit_kind;
  logic       hit_err_cmd_busy;
  logic       hit_err_pstrb;
  logic       hit_err_unlisted;
  logic       hit_err_value;
  logic       hit_err_sweep;
  logic       hit_cmd_wait;
  logic       hit_first_record;
  logic       hit_irq_rise;

  // The events are registered, so that each is seen exactly once whether a
  // cover samples before or after the update of the shadow state.
  always_ff @(posedge i_clk) begin
    hit_reset_dlv <= running && !i_rst_n && i_dlv_tvalid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_status       <= '0;
      hit_first_only   <= 1'b0;
      hit_skip         <= 1'b0;
      hit_skip_flushed <= 1'b0;
      hit_run          <= 1'b0;
      hit_wrap         <= 1'b0;
      hit_size         <= '0;
      hit_no_context   <= 1'b0;
      hit_late_bits    <= 1'b0;
      hit_stall_answer <= 1'b0;
      hit_qry_record   <= 1'b0;
      hit_three_radios <= 1'b0;
      hit_kind         <= '0;
      hit_first_record <= 1'b0;
      hit_cmd_wait     <= 1'b0;
      hit_err_cmd_busy <= 1'b0;
      hit_err_pstrb    <= 1'b0;
      hit_err_unlisted <= 1'b0;
      hit_err_value    <= 1'b0;
      hit_err_sweep    <= 1'b0;
      hit_irq_rise     <= 1'b0;
    end else begin
      hit_status       <= now_status;
      hit_first_only   <= dlv_take && dlv.first && !dlv.last;
      hit_skip         <= dlv_take && dlv.status == ST_DELIVERED && dlv.skip != 0;
      hit_skip_flushed <= dlv_take && dlv.status == ST_FLUSHED && dlv.skip != 0;
      hit_run          <= dlv_take && run_next && run_length >= RUN_BEATS - 3'd1;
      hit_wrap         <= dlv_take && dlv.status == ST_DELIVERED && dlv.qos && dlv.sn == 12'h000
          && wrap_armed && dlv_session == wrap_session;

      hit_size         <= now_size;
      hit_no_context   <= now_no_context;
      hit_late_bits    <= now_late_bits;
      hit_stall_answer <= now_answer_done && stall_cycles >= STALL_CYCLES;

      hit_qry_record   <= |(qry_take & rx_take);
      hit_three_radios <= &rx_take;
      hit_kind         <= now_kind;
      hit_first_record <= |rx_take && !record_seen;
      hit_cmd_wait     <= cmd_cycles != 0 && |rx_waiting;

      // Refusals, one cause each
      hit_err_cmd_busy <= cmd_write && i_pslverr && apb_full && i_pwdata[1:0] != 2'd0
          && cmd_pending && !sweeping;
      hit_err_pstrb    <= apb_write && i_pslverr && apb_listed && !apb_full;
      hit_err_unlisted <= apb_done && i_pslverr && !apb_listed && (!i_pwrite || apb_full);
      hit_err_value    <= apb_write && i_pslverr && apb_listed && apb_full
          && i_paddr != ADDR_CMD && !sweeping;
      hit_err_sweep    <= apb_write && i_pslverr && apb_full && sweeping
          && (i_paddr == ADDR_CMD || i_paddr == ADDR_CNT_SEL);

      hit_irq_rise     <= running && i_irq && !irq_seen;
    end
  end

  // Fields that no cover point reads
  logic unused;
  assign unused = &{1'b0, dlv.addr, dlv.reserved, dlv.radio, dlv.len, dlv.retry, dlv.more,
                    dlv.mgmt, dlv.fn, i_pwdata[31:2], i_prdata[31:2]};

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Delivery status
  c_rx_st_delivered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_status[ST_DELIVERED]);
  c_rx_st_duplicate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_status[ST_DUPLICATE]);
  c_rx_st_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_status[ST_OLD]);
  c_rx_st_no_space :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_status[ST_NO_SPACE]);
  c_rx_st_defrag_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_status[ST_DEFRAG_ERROR]);
  c_rx_st_flushed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_status[ST_FLUSHED]);
  c_rx_st_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_status[ST_INVALID]);

  // Delivery fields and order
  c_rx_first_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_first_only);
  c_rx_skip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_skip);
  c_rx_skip_flushed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_skip_flushed);
  c_rx_release_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_run);
  c_rx_sn_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_wrap);
  c_rx_dlv_stall_answer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_stall_answer);

  // BlockAck answers
  c_rx_ans_size_64 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_size[0]);
  c_rx_ans_size_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_size[1]);
  c_rx_ans_size_512 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_size[2]);
  c_rx_ans_size_1024 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_size[3]);
  c_rx_ans_no_context :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_no_context);
  c_rx_ans_late_bits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_late_bits);

  // Receive input
  c_rx_kind_mpdu :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_kind[0]);
  c_rx_kind_bar :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_kind[1]);
  c_rx_kind_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_kind[2]);
  c_rx_kind_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_kind[3]);
  c_rx_qry_with_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_qry_record);
  c_rx_three_radios :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_three_radios);
  c_rx_first_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_first_record);
  c_rx_cmd_record_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_cmd_wait);

  // Register port refusals
  c_rx_err_cmd_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_err_cmd_busy);
  c_rx_err_pstrb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_err_pstrb);
  c_rx_err_unlisted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_err_unlisted);
  c_rx_err_value :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_err_value);
  c_rx_err_sweep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_err_sweep);

  // Interrupt and reset
  c_rx_irq_rise :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_irq_rise);

  // The reset itself is the event here, so this one has no disable clause.
  c_rx_reset_dlv_valid :
  cover property (@(posedge i_clk) hit_reset_dlv);

endmodule
