// ============================================================================
// aud_rx_in_front.sv  Receive front end of one radio
// ============================================================================

module aud_rx_in_front
  import aud_rx_pkg::*;
#(
    parameter int RADIO = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Receive input
    input  logic              i_rx_tvalid,
    output logic              o_rx_tready,
    input  logic [     127:0] i_rx_tdata,
    input  logic              i_accept,
    input  logic [ N_STA-1:0] i_sta_en,
    input  logic [STAN_W-1:0] i_num_sta,

    // Agreement copy sweep and commands
    input logic             i_sweep_valid,
    input logic [STA_W-1:0] i_sweep_sta,
    input logic             i_cmd_read,
    input logic [STA_W-1:0] i_cmd_read_sta,
    input logic             i_cmd_write,
    input cmd_t             i_cmd,

    // Reservation
    output logic       o_resv_req,
    input  logic       i_resv_grant,
    output logic [1:0] o_undecided,

    // Scoreboard update
    output logic    o_upd_valid,
    input  logic    i_upd_ready,
    output sb_upd_t o_upd,

    // Records to the arbiter
    output logic o_rec_valid,
    input  logic i_rec_pop,
    output rec_t o_rec,
    output logic o_idle,

    // Received event
    output logic              o_rcv_valid,
    output logic [ STA_W-1:0] o_rcv_sta,
    output logic [TIDX_W-1:0] o_rcv_tidx
);

  localparam int REC_DEPTH = 4;
  localparam int UPD_DEPTH = 4;
  localparam int REC_CW = $clog2(REC_DEPTH + 1);
  localparam int UPD_CW = $clog2(UPD_DEPTH + 1);

  typedef struct packed {
    logic              valid;
    logic [WINC_W-1:0] win;
  } agr_t;

  typedef struct packed {
    logic  is_bar;
    logic  invalid;
    desc_t desc;
  } early_t;

  typedef struct packed {
    logic  is_bar;
    logic  invalid;
    logic  agr;
    logic  resv;
    desc_t desc;
  } entry_t;

  // ==========================================================================
  // Decode and checks
  // ==========================================================================

  rx_rec_t             rx;
  logic                handshake;
  logic    [STA_W-1:0] sta_index;
  logic                sta_ok;
  logic                is_mpdu;
  logic                is_bar;
  logic                len_ok;
  logic                invalid;
  early_t              early;
  logic    [     38:0] reserved_unused;
  logic    [ SN_W-1:0] cmd_ssn_unused;

  assign rx = rx_rec_t'(i_rx_tdata);
  assign reserved_unused = rx.reserved;
  assign cmd_ssn_unused = i_cmd.ssn;
  assign handshake = i_rx_tvalid && o_rx_tready;
  assign sta_index = rx.sta[STA_W-1:0];

  // The station checks use the enable table and count of the handshake
  // cycle, so a register write that completes in that cycle never applies.
  assign sta_ok = (int'(rx.sta) < N_STA) && (STAN_W'(rx.sta) < i_num_sta) && i_sta_en[sta_index];
  assign is_mpdu = (rx.kind == KIND_MPDU);
  assign is_bar = (rx.kind == KIND_BAR);
  assign len_ok = (rx.len != '0) && (int'(rx.len) <= MPDU_LEN_MAX);

  assign invalid = !(is_mpdu || is_bar) || !sta_ok || (is_mpdu && (!len_ok || (rx.qos && rx.mgmt)));

  always_comb begin
    early.is_bar     = is_bar;
    early.invalid    = invalid;
    early.desc.addr  = rx.addr;
    early.desc.len   = rx.len;
    early.desc.radio = RADIO_W'(RADIO);
    early.desc.retry = rx.retry;
    early.desc.more  = rx.more;
    early.desc.mgmt  = rx.mgmt;
    early.desc.qos   = rx.qos;
    early.desc.tid   = rx.tid;
    early.desc.sta   = rx.sta;
    early.desc.frag  = rx.frag;
    early.desc.seq   = rx.seq;
  end

  // ==========================================================================
  // Agreement copy
  // ==========================================================================

  logic             ram_en;
  logic             ram_we;
  logic [STA_W-1:0] ram_addr;
  agr_t [N_TID-1:0] ram_wdata;
  agr_t [N_TID-1:0] ram_rdata;
  agr_t [N_TID-1:0] cmd_word;

  // Read of the command's station, two cycles before its write
  always_comb begin
    cmd_word = ram_rdata;
    case (i_cmd.op)
      CMD_AGR_ADD: begin
        cmd_word[i_cmd.tid].valid = 1'b1;
        cmd_word[i_cmd.tid].win   = i_cmd.win;
      end
      CMD_AGR_DEL: cmd_word[i_cmd.tid] = '0;
      CMD_STA_DEL: cmd_word = '0;
      default:     cmd_word = ram_rdata;
    endcase
  end

  // Port use
  // The input is closed during the sweep and while a command is pending, so
  // a record lookup never meets a sweep or command access.
  always_comb begin
    ram_en    = handshake;
    ram_we    = 1'b0;
    ram_addr  = sta_index;
    ram_wdata = '0;
    if (i_sweep_valid) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = i_sweep_sta;
    end else if (i_cmd_write) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = i_cmd.sta;
      ram_wdata = cmd_word;
    end else if (i_cmd_read) begin
      ram_en   = 1'b1;
      ram_addr = i_cmd_read_sta;
    end
  end

  aud_ram_sp #(
      .DEPTH(N_STA),
      .WIDTH($bits(agr_t) * N_TID)
  ) u_copy_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // ==========================================================================
  // Lookup pipeline
  // ==========================================================================

  logic   s1_valid_r;
  logic   s2_valid_r;
  early_t s1_r;
  early_t s2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= handshake;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r <= early;
    s2_r <= s1_r;
  end

  assign o_undecided = 2'(s1_valid_r) + 2'(s2_valid_r);

  // Received event
  // A valid MPDU is counted one cycle after its handshake, by the check
  // that also decides its INVALID status, so the count never waits behind
  // the arbiter.
  assign o_rcv_valid = s1_valid_r && !s1_r.invalid && !s1_r.is_bar;
  assign o_rcv_sta   = s1_r.desc.sta[STA_W-1:0];
  assign o_rcv_tidx  = s1_r.desc.qos ? TIDX_W'(s1_r.desc.tid) : TIDX_W'(N_TID);

  // ==========================================================================
  // Agreement, reservation and update
  // ==========================================================================

  agr_t    copy_entry;
  logic    has_agr;
  logic    is_frag;
  logic    resv;
  logic    upd_push;
  sb_upd_t upd_data;
  entry_t  entry;

  // The non-QoS class never has an agreement, and a BlockAckReq names its
  // TID whatever its QoS bit says.
  assign copy_entry = ram_rdata[s2_r.desc.tid];
  assign has_agr    = copy_entry.valid && !s2_r.invalid && (s2_r.is_bar || s2_r.desc.qos);
  assign is_frag    = !s2_r.is_bar && (s2_r.desc.more || (s2_r.desc.frag != '0));

  assign o_resv_req = s2_valid_r && !s2_r.invalid && !s2_r.is_bar && (is_frag || has_agr);
  assign resv       = o_resv_req && i_resv_grant;

  assign upd_push   = s2_valid_r && has_agr && (s2_r.is_bar || (!is_frag && resv));

  always_comb begin
    upd_data.is_bar = s2_r.is_bar;
    upd_data.sta    = s2_r.desc.sta[STA_W-1:0];
    upd_data.tid    = s2_r.desc.tid;
    upd_data.win    = copy_entry.win;
    upd_data.seq    = s2_r.desc.seq;

    entry.is_bar    = s2_r.is_bar;
    entry.invalid   = s2_r.invalid;
    entry.agr       = has_agr;
    entry.resv      = resv;
    entry.desc      = s2_r.desc;
  end

  // ==========================================================================
  // Queues
  // ==========================================================================

  logic                rec_empty;
  logic                rec_full_unused;
  logic   [REC_CW-1:0] rec_count;
  entry_t              head;
  logic                upd_empty;
  logic                upd_full_unused;
  logic   [UPD_CW-1:0] upd_count;
  logic                upd_pop;

  aud_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH($bits(entry_t))
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (s2_valid_r),
      .i_data (entry),
      .o_full (rec_full_unused),
      .i_pop  (i_rec_pop),
      .o_data (head),
      .o_empty(rec_empty),
      .o_count(rec_count)
  );

  assign upd_pop = o_upd_valid && i_upd_ready;

  aud_fifo #(
      .DEPTH(UPD_DEPTH),
      .WIDTH($bits(sb_upd_t))
  ) u_upd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (upd_push),
      .i_data (upd_data),
      .o_full (upd_full_unused),
      .i_pop  (upd_pop),
      .o_data (o_upd),
      .o_empty(upd_empty),
      .o_count(upd_count)
  );

  assign o_upd_valid = !upd_empty;

  always_comb begin
    o_rec        = '0;
    o_rec.is_bar = head.is_bar;
    o_rec.desc   = head.desc;
    o_rec.pass   = head.invalid;
    o_rec.status = head.invalid ? ST_INVALID : ST_DELIVERED;
    o_rec.agr    = head.agr;
    o_rec.resv   = head.resv;
  end

  assign o_rec_valid = !rec_empty;
  assign o_idle      = !s1_valid_r && !s2_valid_r && rec_empty && upd_empty;

  // ==========================================================================
  // Ready
  // ==========================================================================

  // A record is taken only when its update can follow the ones ahead of it
  // without waiting. The scoreboard relies on this to find every update of
  // the records handed over before a query (at most three, the last one
  // three cycles after its handshake).
  logic [REC_CW:0] occupancy;

  assign occupancy = (REC_CW + 1)'(s1_valid_r) + (REC_CW + 1)'(s2_valid_r) +
      (REC_CW + 1)'(rec_count);

  assign o_rx_tready = i_accept && (occupancy < (REC_CW + 1)'(REC_DEPTH)) && i_upd_ready &&
      (upd_count <= UPD_CW'(1));

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A source may withdraw its request as a reset ends
  a_rx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_rx_tvalid && !o_rx_tready |=> i_rx_tvalid && $stable(
      i_rx_tdata
  ))
  else $error("aud_rx_in_front %0d: record changed before ready", RADIO);

  a_upd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_upd_valid && !i_upd_ready |=> o_upd_valid && $stable(
      o_upd
  ))
  else $error("aud_rx_in_front %0d: update changed before ready", RADIO);

  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !s2_valid_r || !rec_full_unused || i_rec_pop)
  else $error("aud_rx_in_front %0d: record queue overflow", RADIO);

  a_upd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_count <= UPD_CW'(3))
  else $error("aud_rx_in_front %0d: more than three updates in flight", RADIO);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_rec_pop || o_rec_valid)
  else $error("aud_rx_in_front %0d: pop of an empty queue", RADIO);

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {handshake, i_sweep_valid, i_cmd_write, i_cmd_read}
  ))
  else $error("aud_rx_in_front %0d: agreement copy accessed twice in a cycle", RADIO);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_resv_grant || o_resv_req)
  else $error("aud_rx_in_front %0d: reservation granted without a request", RADIO);

`ifndef FORMAL
  a_handshake_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rx_tvalid, o_rx_tready}))
  else $error("aud_rx_in_front %0d: unknown receive handshake", RADIO);
`endif
`endif

endmodule
