// Template reads, patching and the output beat buffer of the order stream.
module wt_ord_beats
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter wt_cfg_t CFG = WT_CFG_FULL,
    parameter type twr_t = wt_twr_t
) (
    input logic clk,
    input logic rst_n,

    input twr_t    twr,
    input wt_ver_t ver,

    // word 0 read a cycle before its beat is patched, later words two cycles before
    input logic                                             next_read,
    input logic [$clog2(2*CFG.templates*WT_TMPL_WORDS)-1:0] next_read_address,
    input logic                                             first_read,
    input logic [              $clog2(2*CFG.templates)-1:0] first_read_address,
    input logic                                             word0_read,
    input logic [              $clog2(2*CFG.templates)-1:0] word0_read_address,

    input logic                                issue,
    input logic          [WT_ORD_RECORD_W-1:0] issue_record,
    input logic          [  WT_ORD_WORD_W-1:0] issue_word,
    input logic                                issue_last,
    input logic                                issue_first_word,  // word 0 from its own copy
    input wt_ord_patch_t [ WT_ORD_RECORDS-1:0] patch,
    input logic          [ WT_ORD_RECORDS-1:0] end_now,

    output logic         template_write,
    output logic         template_bank,
    output logic         template_clear,       // both versions cleared in this cycle
    output logic         template_clear_next,  // and in the next
    output logic         credit,               // room for the beat of a read issued now
    output logic         head_shown,
    output wt_ord_beat_t head,

    output logic [63:0] ord_tdata,
    output logic [ 7:0] ord_tkeep,
    output logic        ord_tvalid,
    output logic        ord_tlast,
    output logic        ord_tuser,
    input  logic        ord_tready
);

  localparam int unsigned Templates = CFG.templates;
  localparam int unsigned TmplW = $clog2(Templates);
  localparam int unsigned WordW = WT_ORD_WORD_W;
  localparam int unsigned RamDepth = 2 * Templates * WT_TMPL_WORDS;
  localparam int unsigned RamW = $clog2(RamDepth);
  localparam int unsigned FirstDepth = 2 * Templates;
  localparam int unsigned FirstW = $clog2(FirstDepth);
  localparam int unsigned ClearDepth = (RamDepth > 1024) ? 1024 : RamDepth;
  localparam int unsigned ClearW = $clog2(ClearDepth);
  localparam int unsigned Banks = RamDepth / ClearDepth;
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned GroupBanks = 2;  // banks behind one copy of the registered inputs
  localparam int unsigned Groups = (Banks + GroupBanks - 1) / GroupBanks;
  localparam int unsigned OutDepth = WT_ORD_OUT_DEPTH;
  localparam int unsigned OutW = $clog2(OutDepth);

  typedef struct packed {
    logic valid;
    logic [WT_ORD_RECORD_W-1:0] record;
    logic [WordW-1:0] word;
    logic natural_last;
    logic newest;
    logic first_word;  // read from the first-word copy
  } read_meta_t;

  function automatic logic [7:0] patch_byte(input logic [7:0] original, input logic [6:0] position,
                                            input logic enable, input logic [6:0] offset,
                                            input logic [63:0] value);
    logic [7:0] distance;
    distance = {1'b0, position} - {1'b0, offset};
    if (enable && (distance[7:3] == '0)) begin
      return value[8*(7-distance[2:0])+:8];
    end
    return original;
  endfunction

  if (FirstDepth > ClearDepth) begin : g_depth_check
    $error("wt_ord_beats: the clear must cover the first-word copies");
  end

  // RESET CLEAR
  // The RAMs hold no reset, so both versions are cleared after reset, every bank of the main
  // copy at once, while the unit reports both versions busy. Reads issued meanwhile return
  // zeros, which is what they would read after the clear.
  logic clear;
  logic [ClearW-1:0] clear_index;
  logic [1:0] clear_age;  // clear one and two cycles ago
  logic read_blank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear <= 1'b1;
      clear_index <= '0;
      clear_age <= '1;
    end else begin
      clear_age <= {clear_age[0], clear};
      if (clear) begin
        clear_index <= clear_index + 1'b1;
        if (clear_index == '1) begin
          clear <= 1'b0;
        end
      end
    end
  end

  assign template_clear = clear;
  assign template_clear_next = clear && (clear_index != '1);
  assign read_blank = clear_age[1];

  // TEMPLATE RAMS
  // Word 0 of every template has two copies of its own, so that a first order and the
  // order it cuts can both be read in one cycle. The main copy is split into banks by its top
  // address bits, so that the clear takes one pass over a bank of 1,024 words.
  twr_t twr_q;
  logic twr_bank_q;
  logic first_write;
  logic [RamW-1:0] write_address;
  logic [FirstW-1:0] first_address;
  logic [63:0] write_data;
  logic [BankW-1:0] read_bank;
  logic [Banks-1:0][63:0] bank_data;
  logic [63:0] main_data;
  logic [63:0] first_data;
  logic [63:0] word0_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twr_q <= '0;
      twr_bank_q <= 1'b0;
    end else begin
      twr_q <= twr;
      twr_bank_q <= ~ver.tmpl;
    end
  end

  assign template_write = twr_q.valid && (twr_q.table_id == WT_TBL_TDATA) &&
      (32'(twr_q.addr) < Templates * WT_TMPL_WORDS);
  assign template_bank = twr_bank_q;
  assign first_write = template_write && (twr_q.addr[WordW-1:0] == '0);
  assign write_address = clear ? RamW'(clear_index) : {twr_bank_q, twr_q.addr[TmplW+WordW-1:0]};
  assign first_address = clear ? clear_index[FirstW-1:0] : {
    twr_bank_q, twr_q.addr[TmplW+WordW-1:WordW]
  };
  assign write_data = clear ? '0 : twr_q.data;

  // MAIN COPY INPUT STAGE
  // The inputs of the main copy are registered once for every two banks (16 macro rows), as
  // the RAM wrapper does for a single RAM, so the start decision that forms the read drives
  // no more registers than before the split. Writes pass the stage with the reads, which
  // keeps their order.
  (* keep *) logic [Groups-1:0] main_we_q;
  (* keep *) logic [Groups-1:0] main_every_q;  // the clear writes every bank
  (* keep *) logic [Groups-1:0][RamW-1:0] main_waddr_q;
  (* keep *) logic [Groups-1:0][63:0] main_wdata_q;
  (* keep *) logic [Groups-1:0] main_re_q;
  (* keep *) logic [Groups-1:0][RamW-1:0] main_raddr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_we_q <= '0;
      main_every_q <= '0;
      main_re_q <= '0;
      read_bank <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        main_we_q[g] <= template_write || clear;
        main_every_q[g] <= clear;
        main_re_q[g] <= next_read;
      end
      if (main_re_q[0]) begin
        read_bank <= BankW'(main_raddr_q[0] >> ClearW);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned g = 0; g < Groups; g++) begin
      main_waddr_q[g] <= write_address;
      main_wdata_q[g] <= write_data;
      main_raddr_q[g] <= next_read_address;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    localparam int unsigned G = b / GroupBanks;

    logic bank_write;
    logic bank_read;

    assign bank_write = main_we_q[G] &&
        (main_every_q[G] || (Banks == 1) || (32'(main_waddr_q[G] >> ClearW) == b));
    assign bank_read = main_re_q[G] && ((Banks == 1) || (32'(main_raddr_q[G] >> ClearW) == b));

    wt_ram_1r1w #(
        .DEPTH(ClearDepth),
        .WIDTH(64)
    ) u_templates (
        .clk(clk),
        .rst_n(rst_n),
        .we(bank_write),
        .waddr(main_waddr_q[G][ClearW-1:0]),
        .wdata(main_wdata_q[G]),
        .re(bank_read),
        .raddr(main_raddr_q[G][ClearW-1:0]),
        .rdata(bank_data[b])
    );
  end

  // a bank's data stays until its next read
  assign main_data = bank_data[read_bank];

  wt_ram_1r1w #(
      .DEPTH(FirstDepth),
      .WIDTH(64)
  ) u_first_words (
      .clk(clk),
      .rst_n(rst_n),
      .we(first_write || clear),
      .waddr(first_address),
      .wdata(write_data),
      .re(first_read),
      .raddr(first_read_address),
      .rdata(first_data)
  );

  wt_ram_1r1w #(
      .DEPTH(FirstDepth),
      .WIDTH(64)
  ) u_word0_copy (
      .clk(clk),
      .rst_n(rst_n),
      .we(first_write || clear),
      .waddr(first_address),
      .wdata(write_data),
      .re(word0_read),
      .raddr(word0_read_address),
      .rdata(word0_data)
  );

  // PATCH
  read_meta_t meta;
  wt_ord_patch_t patch_fields;
  wt_ord_beat_t patched;

  always_comb begin
    logic [63:0] read_data;
    logic [63:0] data;
    if (read_blank) begin
      read_data = '0;
    end else if (meta.word != '0) begin
      read_data = main_data;
    end else begin
      read_data = meta.first_word ? first_data : word0_data;
    end
    patch_fields = patch[meta.record];
    for (int unsigned k = 0; k < 8; k++) begin
      logic [6:0] position;
      logic [7:0] value;
      position = {meta.word, 3'(k)};
      value = read_data[8*(7-k)+:8];
      value = patch_byte(
        value,
        position,
        patch_fields.desc.trigger_en,
        patch_fields.desc.trigger_offset,
        patch_fields.tod_trigger
      );
      value = patch_byte(
        value,
        position,
        patch_fields.desc.story_id_en,
        patch_fields.desc.story_id_offset,
        patch_fields.story_id
      );
      value = patch_byte(
        value,
        position,
        patch_fields.desc.order_id_en,
        patch_fields.desc.order_id_offset,
        patch_fields.order_id
      );
      data[8*k+:8] = value;
    end
    patched.data   = data;
    patched.keep   = meta.natural_last ? patch_fields.last_keep : 8'hff;
    patched.last   = meta.natural_last || (end_now[meta.record] && meta.newest);
    patched.user   = end_now[meta.record] && meta.newest;
    patched.owned  = 1'b1;
    patched.record = meta.record;
    patched.first  = (meta.word == '0);
    patched.newest = meta.newest && !(issue && (issue_record == meta.record));
  end

  // OUTPUT BUFFER
  // The beat on the port is a copy of the buffer entry at the read index, loaded from the
  // next state of the buffer, so the port pins see registers alone. Only ord_tready picks
  // between the beat behind the head and the one held.
  wt_ord_beat_t [OutDepth-1:0] out_beats;
  logic [OutW-1:0] out_read;
  logic [OutW-1:0] out_write;
  logic [OutW:0] out_count;
  logic error_pending;
  logic pop;
  logic written_valid;
  wt_ord_beat_t written;  // beat entering the buffer
  wt_ord_beat_t behind;  // next state of the entry behind the head
  wt_ord_beat_t advance;  // head after a pop
  wt_ord_beat_t stay;  // head without a pop
  logic shown_next;

  function automatic wt_ord_beat_t aged(input wt_ord_beat_t beat,
                                        input logic [WT_ORD_RECORDS-1:0] cut, input logic issued,
                                        input logic [WT_ORD_RECORD_W-1:0] issued_record);
    wt_ord_beat_t result;
    result = beat;
    if (beat.owned) begin
      if (cut[beat.record] && beat.newest) begin
        result.last = 1'b1;
        result.user = 1'b1;
      end
      if (issued && (beat.record == issued_record)) begin
        result.newest = 1'b0;
      end
    end
    return result;
  endfunction

  assign credit = (32'(out_count) + 32'(meta.valid)) < OutDepth;
  assign pop = head_shown && ord_tready;

  // The first beat after reset closes an order the reset may have cut.
  always_comb begin
    written_valid = meta.valid || error_pending;
    if (meta.valid) begin
      written = patched;
    end else begin
      written = '{
          data: '0,
          keep: 8'hff,
          last: 1'b1,
          user: 1'b1,
          owned: 1'b0,
          record: '0,
          first: 1'b0,
          newest: 1'b0
      };
    end
  end

  // HEAD
  always_comb begin
    behind = aged(out_beats[out_read+1'b1], end_now, issue, issue_record);
    advance = (out_count == (OutW + 1)'(1)) ? written : behind;
    stay = (head_shown || !written_valid) ? head : written;
    shown_next = written_valid || (out_count > (OutW + 1)'(1)) ||
        ((out_count == (OutW + 1)'(1)) && !ord_tready);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_shown <= 1'b0;
      head <= '0;
    end else begin
      head_shown <= shown_next;
      head <= pop ? advance : stay;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta <= '0;
      out_beats <= '0;
      out_read <= '0;
      out_write <= '0;
      out_count <= '0;
      error_pending <= 1'b1;
    end else begin
      meta <= '{
          valid: issue,
          record: issue_record,
          word: issue_word,
          natural_last: issue_last,
          newest: 1'b1,
          first_word: issue_first_word
      };

      for (int unsigned i = 0; i < OutDepth; i++) begin
        if (out_beats[i].owned && !(head_shown && (32'(out_read) == i))) begin
          if (end_now[out_beats[i].record] && out_beats[i].newest) begin
            out_beats[i].last <= 1'b1;
            out_beats[i].user <= 1'b1;
          end
          if (issue && (out_beats[i].record == issue_record)) begin
            out_beats[i].newest <= 1'b0;
          end
        end
      end

      if (pop) begin
        out_read <= out_read + 1'b1;
      end
      if (written_valid) begin
        out_beats[out_write] <= written;
        out_write <= out_write + 1'b1;
      end
      if (!meta.valid) begin
        error_pending <= 1'b0;
      end
      out_count <= out_count + (OutW + 1)'(meta.valid || error_pending) - (OutW + 1)'(pop);
    end
  end

  assign ord_tvalid = head_shown;
  assign ord_tdata  = head.data;
  assign ord_tkeep  = head.keep;
  assign ord_tlast  = head.last;
  assign ord_tuser  = head.user;

  // ASSERTIONS
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n) ord_tvalid && !ord_tready |=>
      ord_tvalid && $stable(
      ord_tdata
  ) && $stable(
      ord_tkeep
  ) && $stable(
      ord_tlast
  ) && $stable(
      ord_tuser
  ))
  else $error("wt_ord_beats: beat changed or lost while tready was low");

  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) head_shown |-> head == out_beats[out_read])
  else $error("wt_ord_beats: port beat differs from the buffer head");

  a_head_shown :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> head_shown == (out_count != '0))
  else $error("wt_ord_beats: port valid differs from the buffer level");

  a_no_write_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) template_write |-> !clear)
  else $error("wt_ord_beats: template write while the templates are cleared");

  a_clear_once :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> !clear)
  else $error("wt_ord_beats: template clear outside reset");

  a_out_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |-> (32'(out_count) <= OutDepth))
  else $error("wt_ord_beats: output buffer overflow");

endmodule
