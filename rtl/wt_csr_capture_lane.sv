// Headline capture of one lane: packs a winning story's headline bytes and writes its record.
module wt_csr_capture_lane
  import wt_pkg::*;
#(
    parameter type story_rec_t = wt_story_rec_t,
    parameter type lane_beat_t = wt_lane_beat_t,
    parameter type verdict_t = wt_verdict_t,
    parameter type header_t,
    parameter int unsigned DATA_LEVEL_W = 8,
    parameter int unsigned HEADER_LEVEL_W = 3
) (
    input logic clk,
    // Assertions sample rst_n for their disable condition only.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic cross_rst_n,  // low while the crossings are down
    input logic enable,       // CONTROL.CAPTURE, synchronized
    input logic host_up,

    // LINE PATH TAP
    input story_rec_t story,
    input lane_beat_t beat,
    input verdict_t   verdict,

    // CROSSING
    output logic                         data_push,
    output logic    [              63:0] data_word,
    input  logic    [  DATA_LEVEL_W-1:0] data_free,
    output logic                         header_push,
    output header_t                      header,
    input  logic    [HEADER_LEVEL_W-1:0] header_free,

    output logic drop  // a winning story without a record
);

  localparam int unsigned BYTES = WT_BEAT_BYTES;
  localparam int unsigned FILL_W = $clog2(BYTES);
  localparam int unsigned COUNT_W = FILL_W + 1;
  localparam int unsigned UNIT_WORDS = 4;  // 32-byte record units
  localparam int unsigned WORDS_W = 6;
  localparam int unsigned HEADLINE_MAX = 256;

  typedef enum logic [1:0] {
    IDLE,
    COLLECT,
    FLUSH,
    CLOSE
  } state_e;

  // Data words of a headline of the given length, padded to whole units
  function automatic logic [WORDS_W-1:0] padded_words(input logic [WT_HL_LEN_W-1:0] length);
    logic [WT_HL_LEN_W-1:0] unit_count;
    unit_count = (length + WT_HL_LEN_W'(31)) >> 5;
    return WORDS_W'(unit_count * WT_HL_LEN_W'(UNIT_WORDS));
  endfunction

  // INPUT REGISTERS
  // The tap is registered once, so the line path sees one more load and nothing else.
  story_rec_t story_q;
  lane_beat_t beat_q;
  verdict_t   verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      story_q   <= '0;
      beat_q    <= '0;
      verdict_q <= '0;
    end else begin
      story_q   <= story;
      beat_q    <= beat;
      verdict_q <= verdict;
    end
  end

  // ALIGN
  // The headline bytes of a beat are contiguous, so they are shifted down to byte 0.
  logic [FILL_W-1:0] first_byte;
  logic [COUNT_W-1:0] byte_count;
  logic [63:0] shifted;
  logic [63:0] byte_mask;

  always_comb begin
    first_byte = '0;
    byte_count = '0;
    for (int i = BYTES - 1; i >= 0; i--) begin
      if (beat_q.keep[i]) begin
        first_byte = FILL_W'(i);
      end
    end
    for (int i = 0; i < BYTES; i++) begin
      byte_count = byte_count + COUNT_W'(beat_q.keep[i]);
    end
    shifted   = beat_q.data >> {first_byte, 3'b000};
    byte_mask = '0;
    for (int i = 0; i < BYTES; i++) begin
      byte_mask[8*i+:8] = {8{COUNT_W'(i) < byte_count}};
    end
  end

  logic a1_valid;
  logic a1_last;
  wt_story_t a1_story;
  logic [COUNT_W-1:0] a1_count;
  logic [63:0] a1_bytes;
  verdict_t a1_verdict;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid   <= 1'b0;
      a1_last    <= 1'b0;
      a1_story   <= '0;
      a1_count   <= '0;
      a1_bytes   <= '0;
      a1_verdict <= '0;
    end else begin
      a1_valid   <= beat_q.valid;
      a1_last    <= beat_q.last;
      a1_story   <= beat_q.story;
      a1_count   <= byte_count;
      a1_bytes   <= shifted & byte_mask;
      a1_verdict <= verdict_q;
    end
  end

  // RECORD STATE
  // The state is cleared with the crossing, so a record cut by a reset of either domain is
  // never continued into the FIFOs after they restart.
  state_e state;
  logic cross_up;
  logic take;
  logic [WORDS_W-1:0] needed;
  wt_story_t story_number;
  logic [WT_HL_LEN_W-1:0] length;
  logic [FILL_W-1:0] fill;
  logic [63:0] residue;
  logic [WORDS_W-1:0] words;
  logic verdict_seen;
  logic fcs_bad;
  logic truncated;
  header_t fields;

  assign needed = padded_words(story_q.hl_length);
  assign take = story_q.valid && enable && cross_up && state == IDLE && header_free != '0 &&
      data_free >= DATA_LEVEL_W'(needed);
  assign drop = story_q.valid && !take && (enable || !host_up);

  // Merge
  logic ours;
  logic verdict_ours;
  logic [COUNT_W:0] total;
  logic [127:0] merged;
  logic beat_push;

  assign ours = state == COLLECT && a1_valid && a1_story == story_number;
  assign verdict_ours = state != IDLE && a1_verdict.valid && a1_verdict.story == story_number;
  assign total = (COUNT_W + 1)'(fill) + (COUNT_W + 1)'(a1_count);
  assign merged = {64'd0, residue} | ({64'd0, a1_bytes} << {fill, 3'b000});
  assign beat_push = ours && total >= (COUNT_W + 1)'(BYTES);

  // Flush: the partial word, then zero words up to a whole unit
  logic flush_push;

  assign flush_push = state == FLUSH && (fill != '0 || words[1:0] != 2'd0);

  always_ff @(posedge clk or negedge cross_rst_n) begin
    if (!cross_rst_n) begin
      cross_up <= 1'b0;
      state <= IDLE;
      story_number <= '0;
      length <= '0;
      fill <= '0;
      residue <= '0;
      words <= '0;
      verdict_seen <= 1'b0;
      fcs_bad <= 1'b0;
      truncated <= 1'b0;
      fields <= '0;
    end else begin
      cross_up <= 1'b1;
      if (take) begin
        state <= COLLECT;
        story_number <= story_q.story;
        length <= '0;
        fill <= '0;
        residue <= '0;
        words <= '0;
        verdict_seen <= 1'b0;
        fcs_bad <= 1'b0;
        truncated <= 1'b0;
        fields <= '0;
        fields.lane <= story_q.lane;
        fields.feed <= story_q.feed;
        fields.category <= story_q.category;
        fields.story <= story_q.story;
        fields.seq <= story_q.seq;
        fields.story_id <= story_q.story_id;
        fields.tod_frame <= story_q.tod_frame;
      end else begin
        if (ours) begin
          length <= length + WT_HL_LEN_W'(a1_count);
          fill <= FILL_W'(total);
          residue <= beat_push ? merged[127:64] : merged[63:0];
        end
        if (beat_push || flush_push) begin
          words <= words + 1'b1;
        end
        if (flush_push) begin
          fill <= '0;
          residue <= '0;
        end
        if (verdict_ours) begin
          verdict_seen <= 1'b1;
          fcs_bad <= a1_verdict.fcs_bad;
          truncated <= a1_verdict.trunc;
        end
        case (state)
          COLLECT: begin
            if ((ours && a1_last) || verdict_ours) begin
              state <= FLUSH;
            end
          end
          FLUSH: begin
            if (!flush_push) begin
              state <= CLOSE;
            end
          end
          CLOSE: begin
            if (verdict_seen || verdict_ours) begin
              state <= IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // OUTPUTS
  always_comb begin
    data_push = beat_push || flush_push;
    data_word = beat_push ? merged[63:0] : residue;
    header_push = state == CLOSE && (verdict_seen || verdict_ours);
    header = fields;
    header.length = length;
    header.record_units = 5'(((length + WT_HL_LEN_W'(31)) >> 5) + 1'b1);
    header.truncated = verdict_seen ? truncated : a1_verdict.trunc;
    header.fcs_bad = verdict_seen ? fcs_bad : a1_verdict.fcs_bad;
  end

  // ASSERTIONS
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) beat_q.valid |->
                   ((beat_q.keep >> first_byte) & ((beat_q.keep >> first_byte) + 1'b1)) == '0)
  else $error("wt_csr_capture_lane: headline bytes of a beat are not contiguous");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n || !cross_rst_n) data_push |->
                   data_free != '0)
  else $error("wt_csr_capture_lane: data word pushed without room");

  a_header_room :
  assert property (@(posedge clk) disable iff (!rst_n || !cross_rst_n) header_push |->
                   header_free != '0)
  else $error("wt_csr_capture_lane: header pushed without room");

  a_length_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !cross_rst_n) state != IDLE |->
                   length <= WT_HL_LEN_W'(HEADLINE_MAX))
  else $error("wt_csr_capture_lane: headline over 256 bytes");

  a_words_match :
  assert property (@(posedge clk) disable iff (!rst_n || !cross_rst_n) header_push |->
                   words == padded_words(
      length
  ))
  else $error("wt_csr_capture_lane: data words do not match the record length");

  a_one_push_source :
  assert property (@(posedge clk) disable iff (!rst_n || !cross_rst_n) !(beat_push && flush_push))
  else $error("wt_csr_capture_lane: beat and flush words in one cycle");

endmodule
