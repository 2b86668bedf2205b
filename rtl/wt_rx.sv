// Line receiver that parses Ethernet, IPv4 and UDP, filters multicast groups and cuts headlines through.
module wt_rx
  import wt_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter int unsigned LINE = 0,
    parameter type rx_beat_t = wt_rx_beat_t,
    parameter type filter_t = wt_filter_t
) (
    input  logic                             clk,
    // The assertions also sample rst_n.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      [           63:0]      rx_tdata,
    input  logic      [            7:0]      rx_tkeep,
    input  logic                             rx_tvalid,
    input  logic                             rx_tlast,
    input  logic                             rx_tuser,     // FCS bad, with tlast
    output logic                             rx_tready,
    input  wt_stamp_t                        cycle,
    input  wt_tod_t                          tod_sampled,
    input  filter_t   [CFG.filters-1:0]      filter,
    output rx_beat_t                         beat,
    output logic      [WT_COUNTERS-1:0][1:0] count
);

  localparam int unsigned BEAT_W = 14;  // beat index in a frame, saturating
  localparam int unsigned POS_W = BEAT_W + 3;  // byte position in a frame
  localparam int unsigned FILTERS = CFG.filters;
  localparam int unsigned FEED_FIELD_W = 8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;
  localparam logic [3:0] IP_VERSION = 4'd4;
  localparam logic [3:0] IHL_MIN = 4'd5;
  localparam logic [6:0] L2_PLAIN = 7'd14;
  localparam logic [6:0] L2_TAGGED = 7'd18;
  localparam logic [15:0] HL_OFFSET_MIN = 16'(WT_MSG_HDR_BYTES);
  localparam logic [15:0] HL_LENGTH_MAX = 16'd256;
  localparam logic [15:0] UDP_HDR_BYTES = 16'd8;
  localparam logic [15:0] UDP_LENGTH_MIN = 16'd40;
  localparam int unsigned UDP_WORD = 0;  // aligned transport words
  localparam int unsigned MSG_WORD0 = 1;
  localparam int unsigned MSG_WORD1 = 2;
  localparam int unsigned MSG_WORD2 = 3;
  localparam int unsigned HDR_WORD = 4;  // message bytes 24 to 31
  localparam int unsigned CNT_FRAMES = int'(WT_CNT_RX_FRAMES0) + LINE;
  localparam int unsigned CNT_FILTER = int'(WT_CNT_DROP_FILTER0) + LINE;
  localparam int unsigned CNT_HEADER = int'(WT_CNT_DROP_HEADER0) + LINE;
  localparam int unsigned CNT_RUNT = int'(WT_CNT_DROP_RUNT0) + LINE;
  localparam int unsigned CNT_FCS = int'(WT_CNT_FCS_BAD0) + LINE;

  typedef logic [BEAT_W-1:0] beat_index_t;
  typedef logic [POS_W-1:0] pos_t;

  function automatic logic [7:0] byte_of(input logic [63:0] word, input int unsigned lane);
    return word[8*lane+:8];
  endfunction

  function automatic logic [15:0] be16(input logic [63:0] word, input int unsigned lane);
    return {word[8*lane+:8], word[8*(lane+1)+:8]};
  endfunction

  function automatic logic [31:0] be32(input logic [63:0] word, input int unsigned lane);
    return {be16(word, lane), be16(word, lane + 2)};
  endfunction

  // PORT REGISTER
  // Every port bit is registered before any logic, and tready is a register, so no port reaches
  // another through logic. The parser takes every beat the register holds, so the port needs no
  // skid buffer. A beat keeps the stamp of its cycle at the port.
  logic             ready;
  logic             accept;  // transfer at the port
  logic             p1_valid;
  logic      [63:0] p1_data;
  logic      [ 7:0] p1_keep;
  logic             p1_last;
  logic             p1_user;
  wt_stamp_t        p1_stamp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      ready <= 1'b1;
    end
  end

  assign rx_tready = ready;
  assign accept = rx_tvalid && ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_last  <= 1'b0;
      p1_user  <= 1'b0;
      p1_stamp <= '0;
      p1_keep  <= '0;
    end else begin
      p1_valid <= accept;
      p1_last  <= rx_tlast;
      p1_user  <= rx_tuser;
      p1_stamp <= cycle;
      p1_keep  <= rx_tkeep;
    end
  end

  always_ff @(posedge clk) begin
    p1_data <= rx_tdata;
  end

  // FRAME POSITION
  logic                resync;  // discarding through the next tlast
  logic                frame_beat;
  logic                frame_first;
  logic                capture;  // fields are taken only from beats before tlast
  beat_index_t         index;  // index of the beat in the port register
  logic        [63:16] last_data;  // lanes 0 and 1 are never shifted in
  logic        [ 63:0] shift_two;
  logic        [ 63:0] shift_six;

  assign frame_beat = p1_valid && !resync;
  assign frame_first = frame_beat && (index == '0);
  assign capture = frame_beat && !p1_last;
  assign shift_two = {p1_data[15:0], last_data[63:16]};
  assign shift_six = {p1_data[47:0], last_data[63:48]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync <= 1'b1;
      index  <= '0;
    end else if (p1_valid) begin
      if (p1_last) begin
        resync <= 1'b0;
        index  <= '0;
      end else if (!resync && (index != '1)) begin
        index <= index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      last_data <= p1_data[63:16];
    end
  end

  // ETHERNET AND IPV4 FIELDS
  // Each checked field is taken from the beat that completes it, so a frame that ends in the
  // next beat still counts its failure.
  logic               vlan;
  logic               type_known;
  logic               type_ok;
  logic               ip0_known;  // version and IHL
  logic               ip1_known;  // flags, fragment offset and protocol
  logic               ip2_known;  // destination group
  logic        [ 3:0] ip_version;
  logic        [ 3:0] ihl;
  logic               fragment;
  logic               protocol_udp;
  logic        [31:0] group;
  logic               vlan_next;
  logic        [ 3:0] ihl_next;
  logic        [ 6:0] udp_start_next;
  logic        [ 6:0] udp_start;  // byte position of the UDP header
  logic        [ 6:0] udp_last;  // byte position of its last byte
  logic        [ 6:0] message_start;
  logic        [63:0] ip_word;
  beat_index_t        ip_base;  // beat of the fragment field and the protocol
  logic        [15:0] outer_type;
  logic        [15:0] inner_type;
  logic        [15:0] type_here;  // EtherType in the beat of the version and IHL byte
  logic        [ 7:0] ip_head;  // version and IHL byte
  logic        [ 7:0] protocol_here;
  logic               ip0_beat;
  logic               ip0_here;
  logic               ip2_here;
  logic               ip_located;  // IHL known and at least 5

  assign outer_type = be16(p1_data, 4);
  assign inner_type = be16(p1_data, 0);
  assign ip_word = vlan ? shift_two : shift_six;
  assign ip_base = vlan ? beat_index_t'(3) : beat_index_t'(2);
  assign type_here = vlan ? inner_type : outer_type;
  assign ip_head = vlan ? byte_of(p1_data, 2) : byte_of(p1_data, 6);
  assign protocol_here = vlan ? byte_of(p1_data, 3) : byte_of(p1_data, 7);
  assign ip0_beat = frame_beat && (vlan ? (index == beat_index_t'(2))
      : ((index == beat_index_t'(1)) && (outer_type != ETHERTYPE_VLAN)));
  assign ip0_here = ip0_beat && !p1_last;
  assign ip2_here = capture && (index == ip_base + beat_index_t'(2));
  assign ip_located = ip0_known && (ihl >= IHL_MIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      type_known <= 1'b0;
      type_ok <= 1'b0;
      ip0_known <= 1'b0;
      ip1_known <= 1'b0;
      ip2_known <= 1'b0;
      ip_version <= '0;
      fragment <= 1'b0;
      protocol_udp <= 1'b0;
      group <= '0;
    end else if (frame_first) begin
      type_known <= 1'b0;
      type_ok <= 1'b0;
      ip0_known <= 1'b0;
      ip1_known <= 1'b0;
      ip2_known <= 1'b0;
    end else if (capture) begin
      if ((index == beat_index_t'(1)) && (outer_type != ETHERTYPE_VLAN)) begin
        type_known <= 1'b1;
        type_ok <= (outer_type == ETHERTYPE_IPV4);
      end
      if ((index == beat_index_t'(2)) && vlan) begin
        type_known <= 1'b1;
        type_ok <= (inner_type == ETHERTYPE_IPV4);
      end
      if (ip0_here) begin
        ip0_known  <= 1'b1;
        ip_version <= ip_head[7:4];
      end
      if (index == ip_base) begin
        ip1_known <= 1'b1;
        fragment <= ip_word[53] || (ip_word[52:48] != '0) || (ip_word[63:56] != '0);
        protocol_udp <= (protocol_here == PROTOCOL_UDP);
      end
      if (ip2_here) begin
        ip2_known <= 1'b1;
        group <= be32(ip_word, 0);
      end
    end
  end

  // UDP HEADER POSITION
  // udp_start and the bounds taken from it are registers written with vlan and ihl, rather than
  // sums of them, so the checksum and headline paths that read them start at a register.
  assign vlan_next = (capture && (index == beat_index_t'(1))) ? (outer_type == ETHERTYPE_VLAN)
      : vlan && !frame_first;
  assign ihl_next = ip0_here ? ip_head[3:0] : ihl;
  assign udp_start_next = (vlan_next ? L2_TAGGED : L2_PLAIN) + {1'b0, ihl_next, 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vlan <= 1'b0;
      ihl <= '0;
      udp_start <= L2_PLAIN;
      udp_last <= L2_PLAIN + 7'(UDP_HDR_BYTES) - 1'b1;
      message_start <= L2_PLAIN + 7'(UDP_HDR_BYTES);
    end else begin
      vlan <= vlan_next;
      ihl <= ihl_next;
      udp_start <= udp_start_next;
      udp_last <= udp_start_next + 7'(UDP_HDR_BYTES) - 1'b1;
      message_start <= udp_start_next + 7'(UDP_HDR_BYTES);
    end
  end

  // IPV4 CHECKSUM
  // The header's lane pairs of a beat are added up in its own cycle, so in the cycle of a beat
  // the sum covers every earlier beat of the frame.
  logic [3:0] header_pairs;
  pos_t ip_start;
  pos_t ip_end;
  logic vlan_now;
  logic [17:0] checksum_part;
  logic [20:0] checksum_sum;
  logic checksum_known;  // the whole header is in the sum
  logic [16:0] checksum_fold;
  logic [15:0] checksum_total;
  logic checksum_ok;

  assign vlan_now = (index == beat_index_t'(1)) ? (outer_type == ETHERTYPE_VLAN) : vlan;
  assign ip_start = vlan_now ? pos_t'(L2_TAGGED) : pos_t'(L2_PLAIN);
  assign ip_end   = pos_t'(udp_start);

  always_comb begin
    checksum_part = '0;
    for (int pair = 0; pair < 4; pair++) begin
      pos_t position;
      position = {index, 3'(2 * pair)};
      header_pairs[pair] = (position >= ip_start) && (!ip0_known || (position < ip_end));
      if (header_pairs[pair]) begin
        checksum_part = checksum_part + 18'(be16(p1_data, 2 * pair));
      end
    end
  end

  // The first beat of a frame holds no header bytes, so it only clears the sum. The header's
  // last byte shares the beat of the UDP header's first byte, which never starts a beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checksum_sum   <= '0;
      checksum_known <= 1'b0;
    end else if (frame_beat) begin
      checksum_sum <= frame_first ? '0 : checksum_sum + 21'(checksum_part);
      checksum_known <= !frame_first && (checksum_known
          || (capture && ip_located && (index == beat_index_t'(udp_start[6:3]))));
    end
  end

  assign checksum_fold = 17'(checksum_sum[15:0]) + 17'(checksum_sum[20:16]);
  assign checksum_total = checksum_fold[15:0] + 16'(checksum_fold[16]);
  assign checksum_ok = (checksum_total == 16'hffff);

  // UDP AND MESSAGE HEADER FIELDS
  // The UDP header starts at byte 2 or 6 of a beat, so one 2:1 shift aligns every transport word,
  // and word k is complete in the beat after the one holding the UDP header's first byte. The
  // UDP length and the headline offset share their lanes, 6 and 7 of the beat before their word
  // or 2 and 3 of its own, and are taken there.
  logic [63:0] transport_word;
  beat_index_t udp_beat;  // beat of the UDP header's first byte
  beat_index_t transport_base;
  beat_index_t length_beat;
  beat_index_t offset_beat;
  beat_index_t hdr_index;
  logic [2:0] hdr_lane;
  logic [15:0] pair_here;  // UDP length or headline offset in the port register
  logic [15:0] message_pair;  // message bytes 0 and 1 in the UDP header's last beat
  logic udp_here;  // beat with the UDP header's last byte
  logic msg2_here;
  logic length_known;
  logic msg0_known;  // message version and feed
  logic msg1_known;
  logic msg2_known;
  logic offset_known;
  logic offset_short;
  logic [15:0] udp_length;
  logic [7:0] msg_version;
  logic [FEED_FIELD_W-1:0] msg_feed;
  logic [WT_CAT_W-1:0] category;
  logic [31:0] seq_high;
  logic [31:0] seq_low;
  logic [31:0] story_high;
  logic [31:0] story_low;
  logic [15:0] hl_offset;
  logic [15:0] hl_length;

  assign transport_word = udp_start[2] ? shift_six : shift_two;
  assign udp_beat = beat_index_t'(udp_start[6:3]);
  assign transport_base = udp_beat + 1'b1;
  assign length_beat = udp_beat + beat_index_t'(udp_start[2]);
  assign offset_beat = length_beat + beat_index_t'(3);
  assign hdr_index = transport_base + beat_index_t'(HDR_WORD);
  assign hdr_lane = udp_start[2:0] - 3'd1;
  assign pair_here = udp_start[2] ? be16(p1_data, 2) : be16(p1_data, 6);
  assign message_pair = udp_start[2] ? p1_data[63:48] : p1_data[31:16];
  assign udp_here = frame_beat && ip_located && (index == transport_base + beat_index_t'(UDP_WORD));
  assign msg2_here = capture && ip_located && (index == transport_base + beat_index_t'(MSG_WORD2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_known <= 1'b0;
      msg0_known <= 1'b0;
      msg1_known <= 1'b0;
      msg2_known <= 1'b0;
      offset_known <= 1'b0;
      offset_short <= 1'b0;
      udp_length <= '0;
      msg_version <= '0;
      msg_feed <= '0;
      category <= '0;
      seq_high <= '0;
      seq_low <= '0;
      story_high <= '0;
      story_low <= '0;
      hl_offset <= '0;
      hl_length <= '0;
    end else if (frame_first) begin
      length_known <= 1'b0;
      msg0_known   <= 1'b0;
      msg1_known   <= 1'b0;
      msg2_known   <= 1'b0;
      offset_known <= 1'b0;
    end else if (capture && ip_located) begin
      if (index == length_beat) begin
        length_known <= 1'b1;
        udp_length   <= pair_here;
      end
      if (index == transport_base) begin
        msg0_known <= 1'b1;
        msg_version <= byte_of(64'(message_pair), WT_MH_VERSION);
        msg_feed <= byte_of(64'(message_pair), WT_MH_FEED);
      end
      if (index == transport_base + beat_index_t'(MSG_WORD0)) begin
        category <= transport_word[8*WT_MH_CATEGORY+:WT_CAT_W];
        seq_high <= be32(transport_word, WT_MH_SEQ);
      end
      if (index == transport_base + beat_index_t'(MSG_WORD1)) begin
        msg1_known <= 1'b1;
        seq_low <= be32(transport_word, WT_MH_SEQ + 4 - 8);
        story_high <= be32(transport_word, WT_MH_STORY_ID - 8);
      end
      if (index == offset_beat) begin
        offset_known <= 1'b1;
        offset_short <= (pair_here < HL_OFFSET_MIN);
      end
      if (msg2_here) begin
        msg2_known <= 1'b1;
        story_low  <= be32(transport_word, WT_MH_STORY_ID + 4 - 16);
        hl_offset  <= be16(transport_word, WT_MH_HL_OFFSET - 16);
        hl_length  <= be16(transport_word, WT_MH_HL_LENGTH - 16);
      end
    end
  end

  // DERIVED CHECKS
  // The filter step reads the filter in the cycle its UDP header's last beat is in the port
  // register. The port of a header at lane 2 is complete a beat earlier, so when that last beat
  // ends the frame its match is used there and then, and otherwise it is registered.
  logic match_take;
  logic match_last;
  logic match_known;
  logic match_found;
  wt_feed_t match_feed;
  logic hl_known;
  logic hl_ok;
  beat_index_t hl_first_beat;
  logic [2:0] hl_first_lane;
  beat_index_t hl_last_beat;
  logic [2:0] hl_last_lane;
  logic [FILTERS-1:0] hits;
  logic [FILTERS-1:0] first_hit;  // the lowest entry that matches wins
  logic found_next;
  wt_feed_t feed_next;
  logic [31:0] group_now;
  logic [15:0] udp_port;
  logic [15:0] hl_offset_now;
  logic [15:0] hl_length_now;
  pos_t hl_first_pos;
  pos_t hl_last_pos;
  logic [16:0] hl_message_end;

  // The group is complete no later than the UDP header, so it is in the port register when it
  // is not yet taken (a_match_group). Until the message header is known the headline bounds come
  // from the port register, which holds its last word in the cycle before it is known.
  assign group_now = ip2_known ? group : be32(ip_word, 0);
  assign udp_port = be16(transport_word, 2);
  assign hl_offset_now = msg2_known ? hl_offset : be16(transport_word, WT_MH_HL_OFFSET - 16);
  assign hl_length_now = msg2_known ? hl_length : be16(transport_word, WT_MH_HL_LENGTH - 16);
  assign match_take = udp_here && !p1_last;
  assign match_last = udp_here && p1_last && !udp_start[2] && p1_keep[hdr_lane];

  always_comb begin
    for (int entry = 0; entry < FILTERS; entry++) begin
      hits[entry] = filter[entry].valid && filter[entry].lines[LINE]
          && (filter[entry].group == group_now) && (filter[entry].udp_port == udp_port);
    end
  end

  assign first_hit  = hits & ~(hits - 1'b1);
  assign found_next = (hits != '0);

  always_comb begin
    feed_next = '0;
    for (int entry = 0; entry < FILTERS; entry++) begin
      feed_next = feed_next | (first_hit[entry] ? filter[entry].feed : '0);
    end
  end

  assign hl_first_pos = pos_t'(message_start) + pos_t'(hl_offset_now);
  assign hl_last_pos = pos_t'(udp_last) + pos_t'(hl_offset_now) + pos_t'(hl_length_now);
  assign hl_message_end = 17'(hl_offset_now) + 17'(hl_length_now) + 17'(UDP_HDR_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_known <= 1'b0;
      match_found <= 1'b0;
      match_feed <= '0;
      hl_known <= 1'b0;
      hl_ok <= 1'b0;
      hl_first_beat <= '0;
      hl_first_lane <= '0;
      hl_last_beat <= '0;
      hl_last_lane <= '0;
    end else begin
      // The match is taken once, so a settings commit later in the frame cannot change it.
      if (frame_first) begin
        match_known <= 1'b0;
      end else if (match_take) begin
        match_known <= 1'b1;
        match_found <= found_next;
        match_feed  <= feed_next;
      end
      hl_known <= !frame_first && (msg2_known || msg2_here);
      hl_ok <= (hl_offset_now >= HL_OFFSET_MIN) && (hl_length_now != '0)
          && (hl_length_now <= HL_LENGTH_MAX) && (hl_message_end <= 17'(udp_length));
      {hl_first_beat, hl_first_lane} <= hl_first_pos;
      {hl_last_beat, hl_last_lane} <= hl_last_pos;
    end
  end

  // HEADER DECISION
  // A frame is decided at its header beat, or at its last beat if that comes first. A check
  // counts when the fields it reads were complete in an earlier beat, and a filter failure
  // outranks a header failure. The flags and the fragment offset count with the checksum, once
  // the whole IPv4 header is in. A frame with IHL below 5 has no UDP header and is no runt once
  // its IHL has arrived, so its IHL and its protocol also count in the last beat. The fields of a
  // frame are cleared at its first beat, which still sees those of the frame before, so both
  // failure terms are held low there.
  logic undecided;
  logic undecided_next;
  logic in_story;
  logic story;
  logic index_known;
  logic at_hdr;
  logic end_early;
  logic decide;
  logic runt_here;
  logic no_udp_here;
  logic protocol_last;
  logic filter_fail;
  logic header_fail;
  logic pass;
  logic drop_filter;
  logic drop_header;
  logic drop_runt;
  wt_tod_t frame_tod;

  assign index_known = type_known && type_ok && ip_located;
  assign undecided_next = frame_first || undecided;
  assign at_hdr = frame_beat && undecided_next && index_known && (index == hdr_index);
  assign end_early = frame_beat && undecided_next && p1_last && !at_hdr;
  assign decide = at_hdr || end_early;
  assign runt_here = p1_last && !p1_keep[hdr_lane];
  assign no_udp_here = ip0_beat && p1_last && p1_keep[vlan ? 2 : 6] && (type_here == ETHERTYPE_IPV4)
      && (ip_head[3:0] < IHL_MIN);
  assign protocol_last = frame_beat && p1_last && (index == ip_base) && p1_keep[vlan ? 3 : 7]
      && (protocol_here != PROTOCOL_UDP);

  assign filter_fail = !frame_first && ((type_known && !type_ok) || (ip1_known && !protocol_udp)
      || (match_known && !match_found) || (match_last && !found_next)
      || (ip0_known && (ihl < IHL_MIN) && protocol_last));
  assign header_fail = !frame_first
      && ((ip0_known && ((ip_version != IP_VERSION) || (ihl < IHL_MIN))) || no_udp_here
      || (checksum_known && (!checksum_ok || fragment))
      || (length_known && (udp_length < UDP_LENGTH_MIN))
      || (msg0_known && (msg_version != 8'(WT_MSG_VERSION)))
      || (msg0_known && match_known && (msg_feed != FEED_FIELD_W'(match_feed)))
      || (offset_known && offset_short) || (hl_known && !hl_ok));

  assign pass = at_hdr && !filter_fail && !header_fail && !runt_here;
  assign drop_filter = decide && filter_fail;
  assign drop_header = decide && !filter_fail && header_fail;
  assign drop_runt = decide && !filter_fail && !header_fail && (end_early || runt_here);
  assign story = pass || (frame_beat && in_story && !frame_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undecided <= 1'b0;
      in_story  <= 1'b0;
      frame_tod <= '0;
    end else if (frame_beat) begin
      undecided <= undecided_next && !decide;
      in_story  <= story && !p1_last;
      if (frame_first) begin
        frame_tod <= tod_sampled;
      end
    end
  end

  // HEADLINE BYTES
  logic [7:0] after_first;
  logic [7:0] before_last;
  logic [7:0] headline_keep;
  logic last_byte_here;
  logic headline_done;

  always_comb begin
    if (index > hl_first_beat) begin
      after_first = 8'hff;
    end else if (index == hl_first_beat) begin
      after_first = 8'hff << hl_first_lane;
    end else begin
      after_first = 8'h00;
    end
    if (index < hl_last_beat) begin
      before_last = 8'hff;
    end else if (index == hl_last_beat) begin
      before_last = 8'hff >> (3'd7 - hl_last_lane);
    end else begin
      before_last = 8'h00;
    end
  end

  assign headline_keep  = story ? (after_first & before_last & p1_keep) : 8'h00;
  assign last_byte_here = (index == hl_last_beat) && p1_keep[hl_last_lane];
  assign headline_done  = (index > hl_last_beat) || last_byte_here;

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
    end else begin
      beat.hdr <= pass;
      beat.hl <= (headline_keep != '0);
      beat.data <= p1_data;
      beat.keep <= headline_keep;
      beat.hl_end <= story && last_byte_here;
      beat.eof <= story && frame_beat && p1_last;
      beat.fcs_bad <= story && frame_beat && p1_last && p1_user;
      beat.trunc <= story && frame_beat && p1_last && !headline_done;
      beat.stamp <= p1_stamp;
      if (pass) begin
        beat.fields.version <= msg_version;
        beat.fields.feed <= match_feed;
        beat.fields.category <= category;
        beat.fields.seq <= {seq_high, seq_low};
        beat.fields.story_id <= {story_high, story_low};
        beat.fields.hl_offset <= hl_offset;
        beat.fields.hl_length <= hl_length[WT_HL_LEN_W-1:0];
        beat.tod_frame <= frame_tod;
      end
    end
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= '0;
      count[CNT_FRAMES] <= 2'(frame_beat && p1_last);
      count[CNT_FCS] <= 2'(frame_beat && p1_last && p1_user);
      count[CNT_FILTER] <= 2'(drop_filter);
      count[CNT_HEADER] <= 2'(drop_header);
      count[CNT_RUNT] <= 2'(drop_runt);
    end
  end

  // ASSERTIONS
  logic [1:0] tlast_age;  // tlast accepted one and two cycles ago, the older one counted

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlast_age <= '0;
    end else begin
      tlast_age <= {tlast_age[0] && !resync, accept && rx_tlast};
    end
  end

  a_line_param :
  assert property (@(posedge clk) LINE < CFG.lines)
  else $error("wt_rx: LINE out of range");

  a_udp_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      (udp_start == (vlan ? L2_TAGGED : L2_PLAIN) + {1'b0, ihl, 2'b00})
      && (udp_last == udp_start + 7'(UDP_HDR_BYTES) - 1'b1)
      && (message_start == udp_start + 7'(UDP_HDR_BYTES)))
  else $error("wt_rx: UDP header position differs from the tag and IHL");

  // source rules at the port
  // The MAC cannot hold a beat, so one presented while tready is low is lost rather than held,
  // and no rule asks tvalid to stay up until tready.
  logic [73:0] port_word;
  logic [ 9:0] port_control;  // known whenever a beat is presented

  assign port_word = {rx_tdata, rx_tkeep, rx_tlast, rx_tuser};
  assign port_control = rx_tvalid ? {rx_tkeep, rx_tlast, rx_tlast && rx_tuser} : '0;

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rx_tvalid))
  else $error("wt_rx: tvalid unknown");

  a_beat_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(port_control))
  else $error("wt_rx: tkeep, tlast or tuser of a beat unknown");

  a_full_beats :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !rx_tlast |-> rx_tkeep == 8'hff)
  else $error("wt_rx: partial beat before tlast");

  a_last_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && rx_tlast |-> (rx_tkeep != '0) && ((rx_tkeep & (rx_tkeep + 1'b1)) == '0))
  else $error("wt_rx: tkeep of the last beat is not contiguous from lane 0");

  // tready
  // Each is checked against the reset at the edge before, because a simulation can start with the
  // reset low and no edge on it, and the ready register then keeps its start value until the
  // first clock edge.
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !rx_tready)
  else $error("wt_rx: tready high in reset");

  a_ready_first_cycle :
  assert property (@(posedge clk) !rst_n ##1 rst_n |-> !rx_tready)
  else $error("wt_rx: tready high in the first cycle after reset");

  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n ##1 rst_n |-> rx_tready)
  else $error("wt_rx: tready low out of reset");

  // port register to parser
  a_port_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |=> p1_valid && ({p1_data, p1_keep, p1_last, p1_user, p1_stamp} == $past(
      {port_word, cycle}
  )))
  else $error("wt_rx: accepted beat not in the port register");

  a_port_only_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> !p1_valid)
  else $error("wt_rx: port register holds a beat that was not accepted");

  a_parser_takes :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid |-> frame_beat || resync)
  else $error("wt_rx: beat in the port register not taken by the parser");

  // A tlast beat is counted two cycles after it is accepted, unless the line is resynchronizing
  a_frame_counted :
  assert property (@(posedge clk) disable iff (!rst_n) count[CNT_FRAMES] == 2'(tlast_age[1]))
  else $error("wt_rx: frame count not two cycles after tlast");

  // output
  a_keep_with_hl :
  assert property (@(posedge clk) disable iff (!rst_n) (beat.keep != '0) == beat.hl)
  else $error("wt_rx: keep without hl");

  a_hdr_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat.hdr |-> (beat.fields.hl_length != '0) && (beat.fields.hl_offset >= HL_OFFSET_MIN))
  else $error("wt_rx: header presented with bad lengths");

  a_end_flags :
  assert property (@(posedge clk) disable iff (!rst_n) (beat.fcs_bad || beat.trunc) |-> beat.eof)
  else $error("wt_rx: fcs_bad or trunc without eof");

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pass, drop_filter, drop_header, drop_runt}
  ))
  else $error("wt_rx: two decisions for one frame");

  a_match_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      udp_here |-> ip2_known || (index == ip_base + beat_index_t'(2)))
  else $error("wt_rx: filter match taken without the destination group");

  a_checks_ready :
  assert property (@(posedge clk) disable iff (!rst_n) at_hdr |->
      match_known && hl_known && msg0_known && msg1_known && length_known && offset_known
      && checksum_known && ip1_known)
  else $error("wt_rx: header decision before its checks");

  a_decision_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) decide |-> $onehot(
      {pass, drop_filter, drop_header, drop_runt}
  ))
  else $error("wt_rx: frame decided with no outcome");

  a_no_story_before_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) story |-> !undecided_next || pass)
  else $error("wt_rx: headline bytes before the header decision");

endmodule
