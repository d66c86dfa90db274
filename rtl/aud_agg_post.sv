// ============================================================================
// aud_agg_post.sv  Per-queue visit flags for the aging sweep
// ============================================================================

module aud_agg_post
  import aud_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_post_valid,
    input queue_t i_post_queue,

    // Lowest posted queue, cleared when taken
    output logic   o_valid,
    output queue_t o_queue,
    input  logic   i_take
);

  localparam int WORD = (N_QUEUE < 64) ? N_QUEUE : 64;
  localparam int WORDS = N_QUEUE / WORD;
  localparam int BIT_W = $clog2(WORD);
  localparam int WI_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  function automatic logic [WI_W-1:0] first_word(input logic [WORDS-1:0] vector);
    logic [WI_W-1:0] index;
    index = '0;
    for (int i = WORDS - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = WI_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [BIT_W-1:0] first_bit(input logic [WORD-1:0] vector);
    logic [BIT_W-1:0] index;
    index = '0;
    for (int i = WORD - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = BIT_W'(i);
      end
    end
    return index;
  endfunction

  logic   [N_QUEUE-1:0]           flags_r;
  logic   [N_QUEUE-1:0]           flags_nxt;
  logic   [  WORDS-1:0]           any;
  logic   [  WORDS-1:0]           any_r;
  logic   [  WORDS-1:0]           above;
  logic   [  WORDS-1:0]           above_r;
  logic   [   WORD-1:0]           upper;
  logic   [   WORD-1:0]           upper_r;
  logic   [   WORD-1:0]           upper_word_r;
  logic   [   WI_W-1:0]           last_word;
  logic   [   WI_W-1:0]           last_word_r;
  logic                           masked_r;
  queue_t                         last_r;
  logic                           word_valid_r;
  logic   [   WI_W-1:0]           word_r;
  logic                           bits_valid_r;
  logic   [   WI_W-1:0]           bits_word_r;
  logic   [   WORD-1:0]           bits_r;
  logic                           pick_valid_r;
  queue_t                         pick_r;
  logic   [  WORDS-1:0][WORD-1:0] words;
  logic   [  WORDS-1:0]           take_word;
  logic   [   WORD-1:0]           take_bit;
  logic   [  WORDS-1:0]           post_word;
  logic   [   WORD-1:0]           post_bit;

  // ==========================================================================
  // Flags
  // ==========================================================================

  // Queue numbers decoded by word and by bit, then combined per flag. A post
  // of the queue being taken in the same cycle keeps its flag.
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      take_word[w] = i_take && ((o_queue >> BIT_W) == QUEUE_W'(w));
      post_word[w] = i_post_valid && ((i_post_queue >> BIT_W) == QUEUE_W'(w));
    end
    for (int b = 0; b < WORD; b++) begin
      take_bit[b] = o_queue[BIT_W-1:0] == BIT_W'(b);
      post_bit[b] = i_post_queue[BIT_W-1:0] == BIT_W'(b);
    end
    for (int w = 0; w < WORDS; w++) begin
      for (int b = 0; b < WORD; b++) begin
        flags_nxt[w*WORD+b] = (flags_r[w*WORD+b] && !(take_word[w] && take_bit[b]))
                            || (post_word[w] && post_bit[b]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '0;
      last_r  <= '0;
    end else begin
      flags_r <= flags_nxt;
      if (i_take) begin
        last_r <= o_queue;
      end
    end
  end

  // ==========================================================================
  // Find first
  // ==========================================================================

  assign words = flags_r;

  // Posted queues are taken in turn from the last one taken, so that a low
  // queue posted again after every visit cannot keep the others waiting.
  assign last_word = WI_W'(last_r >> BIT_W);
  assign upper     = ~WORD'(0) << ((BIT_W + 1)'(BIT_W'(last_r)) + 1'b1);

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      any[w] = words[w] != '0;
      if (WI_W'(w) > last_word) begin
        above[w] = any[w];
      end else if (WI_W'(w) == last_word) begin
        above[w] = (words[w] & upper) != '0;
      end else begin
        above[w] = 1'b0;
      end
    end
  end

  // Word summary, first word, its bits, first bit. A pick can be up to four
  // cycles old, so it is checked against the live flag before it is shown.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      any_r        <= '0;
      above_r      <= '0;
      word_valid_r <= 1'b0;
      bits_valid_r <= 1'b0;
      pick_valid_r <= 1'b0;
    end else begin
      any_r        <= any;
      above_r      <= above;
      word_valid_r <= any_r != '0;
      bits_valid_r <= word_valid_r;
      pick_valid_r <= bits_valid_r && bits_r != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    upper_r      <= upper;
    last_word_r  <= last_word;
    word_r       <= (above_r != '0) ? first_word(above_r) : first_word(any_r);
    masked_r     <= (above_r != '0) && first_word(above_r) == last_word_r;
    upper_word_r <= upper_r;
    bits_word_r  <= word_r;
    bits_r       <= words[word_r] & (masked_r ? upper_word_r : ~WORD'(0));
    pick_r       <= QUEUE_W'({bits_word_r, first_bit(bits_r)});
  end

  assign o_valid = pick_valid_r && flags_r[pick_r];
  assign o_queue = pick_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("aud_agg_post: take with no posted queue");

  a_post_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_post_valid))
  else $error("aud_agg_post: post valid unknown");
`endif

endmodule
