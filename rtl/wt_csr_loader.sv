// Table-write record stream from the BAR0 window and channel H2C0, with the commit sequencer.
module wt_csr_loader
  import wt_pkg::*;
#(
    parameter type rec_t,
    parameter type stream_t = wt_stream_t,
    parameter int unsigned REC_LEVEL_W = 7
) (
    input logic clk_host,
    input logic rst_host_n,
    input logic cross_rst_n, // low while the crossings are down
    input logic line_up,     // line domain out of reset, synchronized

    // BAR0 RECORDS
    input logic              bar_busy,          // a BAR0 write executes in this cycle
    input logic              bar_table,         // TW_DATA completed a record
    input wt_table_e         bar_table_id,
    input logic       [15:0] bar_addr,
    input logic       [63:0] bar_data,
    input logic              bar_commit,        // COMMIT write, or TW_DATA with table COMMIT
    input wt_commit_t        bar_commit_value,
    input logic              resume,

    // SETTINGS CAPTURED BY A COMMIT
    input wt_filter_t [WT_FILTERS-1:0] filter,
    input logic       [          63:0] order_id_base,
    input logic       [          63:0] caps_word,

    // CHANNEL H2C0
    input  stream_t h2c,
    output logic    h2c_ready,

    // RECORD FIFO
    output logic                   rec_push,
    output rec_t                   rec_data,
    input  logic [REC_LEVEL_W-1:0] rec_free,

    // LOADER STATE
    input  logic        applied_toggle,  // synchronized, flips at each applied commit
    output logic        held,            // LOADER.DISCARD
    output logic        pending,         // STATUS.COMMIT_PENDING
    output logic        seq_active,
    output logic        h2c_commit,      // an H2C0 commit issues in this cycle
    output logic        commit_overrun,
    output logic [31:0] discarded
);

  localparam logic [REC_LEVEL_W-1:0] REC_MARGIN = REC_LEVEL_W'(2);
  localparam int unsigned COMMIT_W = $bits(wt_commit_t);

  // Commit sequencer: the filters, the order ID base and the caps, then the commit record
  localparam int unsigned STEP_W = 5;
  localparam logic [STEP_W-1:0] STEP_ORDER_ID = STEP_W'(WT_FILTERS);
  localparam logic [STEP_W-1:0] STEP_CAPS = STEP_W'(WT_FILTERS + 1);
  localparam logic [STEP_W-1:0] STEP_COMMIT = STEP_W'(WT_FILTERS + 2);

  // H2C0 record word 1
  localparam int unsigned H2C_PRESENT = 63;

  // H2C0 INTAKE
  // Beat 0 waits in its own register, so the record register can drain while the next arrives.
  logic running;
  logic h2c_phase;
  logic [63:0] h2c_word0;
  logic h2c_full;
  logic [63:0] h2c_data;
  logic [63:0] h2c_meta;
  logic h2c_take;
  logic h2c_go;

  assign h2c_ready = running && (!h2c_phase || !h2c_full || h2c_go);
  assign h2c_take  = h2c.valid && h2c_ready;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      running   <= 1'b0;
      h2c_phase <= 1'b0;
      h2c_word0 <= '0;
      h2c_full  <= 1'b0;
      h2c_data  <= '0;
      h2c_meta  <= '0;
    end else begin
      running <= 1'b1;
      if (h2c_take) begin
        h2c_phase <= !h2c_phase && !h2c.last;
        if (!h2c_phase) begin
          h2c_word0 <= h2c.data;
        end
      end
      if (h2c_take && h2c_phase) begin
        h2c_full <= 1'b1;
        h2c_data <= h2c_word0;
        h2c_meta <= h2c.data;
      end else if (h2c_go) begin
        h2c_full <= 1'b0;
      end
    end
  end

  // H2C0 DECODE
  wt_table_e h2c_table_id;
  logic h2c_present;
  logic h2c_is_commit;
  logic h2c_is_table;
  wt_commit_t h2c_commit_value;
  logic h2c_room;
  logic h2c_push;
  logic h2c_discard;

  assign h2c_table_id = wt_table_e'(h2c_meta[19:16]);
  assign h2c_present = h2c_meta[H2C_PRESENT];
  assign h2c_is_commit = h2c_table_id == WT_TBL_COMMIT;
  assign h2c_is_table = h2c_table_id <= WT_TBL_TDATA;
  assign h2c_commit_value = wt_commit_t'(h2c_data[COMMIT_W-1:0]);
  assign h2c_room = rec_free >= REC_MARGIN;

  // A commit waits while another is pending, and the records behind it wait too
  assign h2c_go = h2c_full && !bar_busy && !seq_active &&
      (!h2c_present || held || (h2c_is_commit ? (!pending && h2c_room) : (!h2c_is_table || h2c_room)));
  assign h2c_discard = h2c_go && h2c_present && held;
  assign h2c_commit = h2c_go && h2c_present && !held && h2c_is_commit;
  assign h2c_push = h2c_go && h2c_present && !held && h2c_is_table;

  // COMMITS
  logic commit_issue;
  wt_commit_t commit_value;
  logic discard;
  logic bar_push;
  logic seq_push;
  logic direct_push;
  logic [STEP_W-1:0] seq_step;
  wt_commit_t seq_commit;
  rec_t seq_record;
  rec_t direct_record;

  assign commit_value = h2c_commit ? h2c_commit_value : bar_commit_value;
  assign commit_issue = (bar_commit && !held && !pending) || h2c_commit;
  assign commit_overrun = bar_commit && !held && pending;
  assign discard = (held && (bar_commit || bar_table)) || h2c_discard;
  assign bar_push = bar_table && !held && bar_table_id <= WT_TBL_TDATA;

  // A commit without settings goes out at once, one with settings after the captured words
  assign direct_push = bar_push || h2c_push || (commit_issue && !commit_value.settings);
  assign seq_push = seq_active && rec_free != '0;

  always_comb begin
    direct_record = '0;
    direct_record.setting = 1'b0;
    if (commit_issue) begin
      direct_record.table_id = WT_TBL_COMMIT;
      direct_record.data = 64'(commit_value);
    end else if (h2c_push) begin
      direct_record.table_id = h2c_table_id;
      direct_record.addr = h2c_meta[15:0];
      direct_record.data = h2c_data;
    end else begin
      direct_record.table_id = bar_table_id;
      direct_record.addr = bar_addr;
      direct_record.data = bar_data;
    end

    seq_record = '0;
    seq_record.table_id = WT_TBL_COMMIT;
    if (seq_step < STEP_ORDER_ID) begin
      seq_record.setting = 1'b1;
      seq_record.addr = WT_REG_FILTER + {8'd0, seq_step[3:0], 3'd0};
      seq_record.data = 64'(filter[seq_step[3:0]]);
    end else if (seq_step == STEP_ORDER_ID) begin
      seq_record.setting = 1'b1;
      seq_record.addr = WT_REG_ORDER_ID;
      seq_record.data = order_id_base;
    end else if (seq_step == STEP_CAPS) begin
      seq_record.setting = 1'b1;
      seq_record.addr = WT_REG_CAPS;
      seq_record.data = caps_word;
    end else begin
      seq_record.data = 64'(seq_commit);
    end
  end

  assign rec_push = seq_push || direct_push;
  assign rec_data = seq_push ? seq_record : direct_record;

  // A line reset in the middle of the sequence clears it with the crossing.
  always_ff @(posedge clk_host or negedge cross_rst_n) begin
    if (!cross_rst_n) begin
      seq_active <= 1'b0;
      seq_step   <= '0;
      seq_commit <= '0;
    end else begin
      if (commit_issue && commit_value.settings) begin
        seq_active <= 1'b1;
        seq_step   <= '0;
        seq_commit <= commit_value;
      end else if (seq_push) begin
        seq_step <= seq_step + 1'b1;
        if (seq_step == STEP_COMMIT) begin
          seq_active <= 1'b0;
        end
      end
    end
  end

  // LOADER STATE
  // DISCARD is set by a host reset and held set while the line domain is in reset, and only the
  // host clears it, so a load cut by a reset can never be committed.
  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      held <= 1'b1;
      discarded <= '0;
    end else if (!line_up) begin
      held <= 1'b1;
      discarded <= '0;
    end else if (resume) begin
      held <= 1'b0;
      discarded <= '0;
    end else if (discard) begin
      discarded <= discarded + 32'd1;
    end
  end

  // The applied toggle and its copy here restart from zero with the crossings.
  logic applied_seen;
  logic applied;

  assign applied = applied_toggle != applied_seen;

  always_ff @(posedge clk_host or negedge cross_rst_n) begin
    if (!cross_rst_n) begin
      applied_seen <= 1'b0;
    end else begin
      applied_seen <= applied_toggle;
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      pending <= 1'b0;
    end else if (!line_up) begin
      pending <= 1'b0;
    end else if (commit_issue) begin
      pending <= 1'b1;
    end else if (applied) begin
      pending <= 1'b0;
    end
  end

  // ASSERTIONS
  a_record_room :
  assert property (@(posedge clk_host) disable iff (!rst_host_n || !cross_rst_n) rec_push |->
                   rec_free != '0)
  else $error("wt_csr_loader: record pushed without room");

  a_no_record_while_held :
  assert property (@(posedge clk_host) disable iff (!rst_host_n || !cross_rst_n) held |-> !rec_push)
  else $error("wt_csr_loader: record pushed while the loader discards");

  a_one_commit_pending :
  assert property (@(posedge clk_host) disable iff (!rst_host_n || !cross_rst_n) pending |->
                   !commit_issue)
  else $error("wt_csr_loader: second commit issued while one is pending");

  a_one_source :
  assert property (@(posedge clk_host) disable iff (!rst_host_n || !cross_rst_n)
                   !(h2c_go && (bar_table || bar_commit)))
  else $error("wt_csr_loader: BAR0 and H2C0 records in one cycle");

  a_no_direct_in_sequence :
  assert property (@(posedge clk_host) disable iff (!rst_host_n || !cross_rst_n) seq_active |->
                   !direct_push)
  else $error("wt_csr_loader: record pushed into a settings sequence");

  a_h2c_stable :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) h2c_full && !h2c_go |=> h2c_full &&
                   $stable(
      h2c_meta
  ) && $stable(
      h2c_data
  ))
  else $error("wt_csr_loader: waiting H2C0 record changed");

endmodule
