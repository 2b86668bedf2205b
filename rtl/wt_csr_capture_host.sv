// Capture record output on channel C2H1: header words, then the lane's data words.
module wt_csr_capture_host
  import wt_pkg::*;
#(
    parameter type header_t,
    parameter type stream_t = wt_stream_t
) (
    input logic clk_host,
    input logic rst_host_n,
    input logic cross_rst_n, // low while the crossings are down

    // CROSSINGS, ONE PER LANE
    input  logic    [WT_LANES-1:0]       header_valid,
    input  header_t [WT_LANES-1:0]       header,
    output logic    [WT_LANES-1:0]       header_pop,
    input  logic    [WT_LANES-1:0]       data_valid,
    input  logic    [WT_LANES-1:0][63:0] data,
    output logic    [WT_LANES-1:0]       data_pop,

    // CHANNEL C2H1
    output stream_t c2h,
    input  logic    c2h_ready
);

  localparam int unsigned HEADER_WORDS = 4;
  localparam int unsigned BEATS_W = 6;  // up to 36 beats a record

  function automatic logic [HEADER_WORDS-1:0][63:0] header_words(input header_t value);
    logic [HEADER_WORDS-1:0][63:0] words;
    words = '0;
    words[0][8:0] = value.length;
    words[0][13:9] = value.record_units;
    words[0][16] = value.lane;
    words[0][18:17] = value.feed;
    words[0][19] = value.truncated;
    words[0][20] = value.fcs_bad;
    words[0][29:24] = value.category;
    words[0][47:40] = value.story;
    words[1] = value.seq;
    words[2] = value.story_id;
    words[3] = value.tod_frame;
    return words;
  endfunction

  // CROSSING STATE
  logic cross_up;

  always_ff @(posedge clk_host or negedge cross_rst_n) begin
    if (!cross_rst_n) begin
      cross_up <= 1'b0;
    end else begin
      cross_up <= 1'b1;
    end
  end

  // RECORD SELECT
  // Lanes take turns, and a record is sent whole before the next one starts.
  logic busy;
  logic lane;
  logic priority_lane;
  logic start_lane;
  logic [BEATS_W-1:0] beat;
  logic [BEATS_W-1:0] beats;
  logic cut;
  logic [HEADER_WORDS-1:0][63:0] words;
  logic load;
  logic start;
  logic next_valid;
  logic [63:0] next_data;
  logic next_last;
  logic next_cut;

  assign start_lane = header_valid[priority_lane] ? priority_lane : !priority_lane;
  assign words = header_words(header[busy?lane : start_lane]);
  assign load = !c2h.valid || c2h_ready;
  assign next_cut = cut || !cross_up;

  // A record cut by a reset of the crossing is finished with zero words, so the channel still
  // sees its length.
  always_comb begin
    start = 1'b0;
    next_valid = 1'b0;
    next_data = '0;
    next_last = 1'b0;
    header_pop = '0;
    data_pop = '0;
    if (!busy) begin
      start = cross_up && header_valid[start_lane];
      next_valid = start;
      next_data = words[0];
    end else if (beat < BEATS_W'(HEADER_WORDS)) begin
      next_valid = 1'b1;
      next_data = next_cut ? '0 : words[beat[1:0]];
      next_last = beat == beats - 1'b1;
      header_pop[lane] = load && !next_cut && beat == BEATS_W'(HEADER_WORDS - 1);
    end else begin
      next_valid = next_cut || data_valid[lane];
      next_data = next_cut ? '0 : data[lane];
      next_last = beat == beats - 1'b1;
      data_pop[lane] = load && !next_cut && data_valid[lane];
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      busy <= 1'b0;
      lane <= 1'b0;
      priority_lane <= 1'b0;
      beat <= '0;
      beats <= '0;
      cut <= 1'b0;
      c2h <= '0;
    end else begin
      if (load) begin
        c2h.valid <= next_valid;
        c2h.data  <= next_data;
        c2h.keep  <= '1;
        c2h.last  <= next_last;
        c2h.user  <= next_last && next_cut;
      end
      if (load && start) begin
        busy <= 1'b1;
        lane <= start_lane;
        priority_lane <= !start_lane;
        beat <= 6'd1;
        beats <= BEATS_W'(header[start_lane].record_units) * BEATS_W'(HEADER_WORDS);
        cut <= 1'b0;
      end else if (busy) begin
        if (!cross_up) begin
          cut <= 1'b1;
        end
        if (load && next_valid) begin
          beat <= beat + 1'b1;
          if (next_last) begin
            busy <= 1'b0;
            cut  <= 1'b0;
          end
        end
      end
    end
  end

  // ASSERTIONS
  a_c2h_stable :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) c2h.valid && !c2h_ready |=>
                   c2h.valid && $stable(
      c2h.data
  ) && $stable(
      c2h.last
  ))
  else $error("wt_csr_capture_host: C2H1 beat changed under backpressure");

  a_pop_header_once :
  assert property (@(posedge clk_host) disable iff (!rst_host_n || !cross_rst_n) $onehot0(
      header_pop
  ) && (header_pop & ~header_valid) == '0)
  else $error("wt_csr_capture_host: header popped while empty");

  a_pop_data :
  assert property (@(posedge clk_host) disable iff (!rst_host_n || !cross_rst_n) (data_pop &
                                                                                   ~data_valid) ==
                   '0)
  else $error("wt_csr_capture_host: data popped while empty");

  a_record_length :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) busy |-> beats >= BEATS_W'(
      HEADER_WORDS
  ) && beat <= beats)
  else $error("wt_csr_capture_host: record beat count out of range");

endmodule
