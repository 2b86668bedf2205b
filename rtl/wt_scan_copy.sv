// Table copy shared by two engines, one single-port RAM set per engine, image, bank and way.
module wt_scan_copy
  import wt_pkg::*;
#(
    localparam int unsigned ENGINES_PER_COPY = 2,
    localparam int unsigned IMAGES = 2,
    localparam int unsigned BANKS = 2,
    localparam int unsigned WAY_W = $clog2(WT_WAYS)
) (
    input logic clk,
    input logic rst_n,

    // table writes, broadcast to every copy
    input logic sweep,  // clear both images after reset
    input wt_state_t sweep_index,
    input logic write_root,
    input logic write_bucket,
    input logic write_output,
    input logic write_image,
    input logic write_bank,
    input logic [WT_BANK_BUCKET_W-1:0] write_bucket_index,
    input logic [WAY_W-1:0] write_way,
    input wt_state_t write_state,
    input wt_sym_t write_symbol,
    input wt_way_t write_way_data,
    input wt_out_list_t write_out_data,
    input wt_state_t write_root_data,

    // bucket lookups
    input logic [ENGINES_PER_COPY-1:0] lookup_valid,
    input logic [ENGINES_PER_COPY-1:0] lookup_image,
    input logic [ENGINES_PER_COPY-1:0][BANKS-1:0][WT_BANK_BUCKET_W-1:0] lookup_bucket,
    input wt_sym_t [ENGINES_PER_COPY-1:0] lookup_symbol,
    output wt_way_t [ENGINES_PER_COPY-1:0][BANKS*WT_WAYS-1:0] lookup_ways,
    output wt_state_t [ENGINES_PER_COPY-1:0] lookup_root,

    // output list reads
    input logic [ENGINES_PER_COPY-1:0] list_valid,
    input logic [ENGINES_PER_COPY-1:0] list_image,
    input wt_state_t [ENGINES_PER_COPY-1:0] list_state,
    output wt_out_list_t [ENGINES_PER_COPY-1:0] list_outs
);

  localparam int unsigned BUCKETS = 2 ** WT_BANK_BUCKET_W;
  localparam int unsigned STATES = 2 ** WT_STATE_W;
  localparam int unsigned WAY_BITS = $bits(wt_way_t);
  localparam int unsigned LIST_BITS = $bits(wt_out_list_t);

  // ROOT ROWS
  wt_state_t root[IMAGES][WT_SYMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned v = 0; v < IMAGES; v++) begin
        for (int unsigned s = 0; s < WT_SYMS; s++) begin
          root[v][s] <= '0;
        end
      end
    end else if (write_root) begin
      root[write_image][write_symbol] <= write_root_data;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < ENGINES_PER_COPY; e++) begin
      if (lookup_valid[e]) begin
        lookup_root[e] <= root[lookup_image[e]][lookup_symbol[e]];
      end
    end
  end

  // READ SELECT
  // Reads that meet the reset sweep lose the RAM port, so their data is masked to an empty table.
  logic [ENGINES_PER_COPY-1:0] lookup_image_q;
  logic [ENGINES_PER_COPY-1:0] lookup_clean;
  logic [ENGINES_PER_COPY-1:0] list_image_q;
  logic [ENGINES_PER_COPY-1:0] list_clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_image_q <= '0;
      lookup_clean <= '0;
      list_image_q <= '0;
      list_clean <= '0;
    end else begin
      lookup_image_q <= lookup_image;
      lookup_clean <= {ENGINES_PER_COPY{!sweep}};
      list_image_q <= list_image;
      list_clean <= {ENGINES_PER_COPY{!sweep}};
    end
  end

  // BUCKET RAMS
  // Each way has its own RAM, so a single-way table write needs no read-modify-write.
  wt_way_t way_rdata[IMAGES][ENGINES_PER_COPY][BANKS][WT_WAYS];

  for (genvar v = 0; v < IMAGES; v++) begin : g_image
    for (genvar e = 0; e < ENGINES_PER_COPY; e++) begin : g_engine
      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        for (genvar w = 0; w < WT_WAYS; w++) begin : g_way
          localparam bit IMAGE = 1'(v);
          localparam bit BANK = 1'(b);
          localparam logic [WAY_W-1:0] WAY = WAY_W'(w);

          logic way_write;
          logic way_en;
          logic [WT_BANK_BUCKET_W-1:0] way_addr;
          wt_way_t way_wdata;

          assign way_write = sweep || (write_bucket && (write_image == IMAGE) &&
              (write_bank == BANK) && (write_way == WAY));
          assign way_en = way_write || (lookup_valid[e] && (lookup_image[e] == IMAGE));
          assign way_wdata = sweep ? '0 : write_way_data;

          always_comb begin
            if (sweep) begin
              way_addr = sweep_index[WT_BANK_BUCKET_W-1:0];
            end else if (way_write) begin
              way_addr = write_bucket_index;
            end else begin
              way_addr = lookup_bucket[e][b];
            end
          end

          wt_ram_sp #(
              .DEPTH(BUCKETS),
              .WIDTH(WAY_BITS)
          ) u_ram (
              .clk(clk),
              .rst_n(rst_n),
              .en(way_en),
              .we(way_write),
              .addr(way_addr),
              .wdata(way_wdata),
              .rdata(way_rdata[v][e][b][w])
          );
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENGINES_PER_COPY; e++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned w = 0; w < WT_WAYS; w++) begin
          lookup_ways[e][b*WT_WAYS+w] = way_rdata[lookup_image_q[e]][e][b][w];
          lookup_ways[e][b*WT_WAYS+w].valid = way_rdata[lookup_image_q[e]][e][b][w].valid &&
              lookup_clean[e];
        end
      end
    end
  end

  // OUTPUT LIST RAMS
  wt_out_list_t list_rdata[IMAGES][ENGINES_PER_COPY];

  for (genvar v = 0; v < IMAGES; v++) begin : g_list_image
    for (genvar e = 0; e < ENGINES_PER_COPY; e++) begin : g_list_engine
      localparam bit IMAGE = 1'(v);

      logic list_write;
      logic list_en;
      wt_state_t list_addr;
      wt_out_list_t list_wdata;

      assign list_write = sweep || (write_output && (write_image == IMAGE));
      assign list_en = list_write || (list_valid[e] && (list_image[e] == IMAGE));
      assign list_wdata = sweep ? '0 : write_out_data;

      always_comb begin
        if (sweep) begin
          list_addr = sweep_index;
        end else if (list_write) begin
          list_addr = write_state;
        end else begin
          list_addr = list_state[e];
        end
      end

      wt_ram_sp #(
          .DEPTH(STATES),
          .WIDTH(LIST_BITS)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .en(list_en),
          .we(list_write),
          .addr(list_addr),
          .wdata(list_wdata),
          .rdata(list_rdata[v][e])
      );
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < ENGINES_PER_COPY; e++) begin
      list_outs[e] = list_clean[e] ? list_rdata[list_image_q[e]][e] : '0;
    end
  end

  // ASSERTIONS
  for (genvar e = 0; e < ENGINES_PER_COPY; e++) begin : g_checks
    a_bucket_image_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_bucket && lookup_valid[e] |-> lookup_image[e] != write_image)
    else $error("wt_scan_copy: bucket write to an image under lookup");

    a_root_image_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_root && lookup_valid[e] |-> lookup_image[e] != write_image)
    else $error("wt_scan_copy: root write to an image under lookup");

    a_list_image_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_output && list_valid[e] |-> list_image[e] != write_image)
    else $error("wt_scan_copy: output list write to an image under read");
  end

  a_no_write_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep |-> !(write_root || write_bucket || write_output))
  else $error("wt_scan_copy: table write during the reset sweep");

  a_one_table :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {write_root, write_bucket, write_output}
  ))
  else $error("wt_scan_copy: two table writes in one cycle");

endmodule
