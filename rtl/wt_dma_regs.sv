// DMA channel and global registers, with the MSI-X table access port.
module wt_dma_regs
  import wt_pkg::*;
#(
    parameter  type         reg_req_t = wt_reg_req_t,
    parameter  type         reg_rsp_t = wt_reg_rsp_t,
    localparam int unsigned CHANS     = WT_DMA_CHANS,
    localparam int unsigned VECTORS   = WT_DMA_VECTORS,
    localparam int unsigned ENTRY_W   = $clog2(VECTORS)
) (
    input logic clk,
    input logic rst_n,

    // ACCESS
    input  reg_req_t reg_req,
    output reg_rsp_t reg_rsp,

    // CHANNEL SETTINGS
    output logic [CHANS-1:0][63:0] ring_base,
    output logic [CHANS-1:0][ 3:0] ring_size,
    output logic [CHANS-1:0][15:0] tail,
    output logic [CHANS-1:0]       run,
    output logic [CHANS-1:0]       irq_enable,
    output logic [CHANS-1:0]       wb_en,
    output logic [CHANS-1:0][63:0] wb_addr,
    output logic [CHANS-1:0][15:0] irq_count,
    output logic [CHANS-1:0][15:0] irq_time,
    output logic [CHANS-1:0]       abort_cmd,
    output logic [CHANS-1:0]       clear_cmd,
    output logic [CHANS-1:0]       head_we,
    output logic [     15:0]       head_wdata,

    // CHANNEL STATUS
    input logic          [CHANS-1:0][15:0] head,
    input logic          [CHANS-1:0][ 1:0] state,
    input wt_dma_cause_e [CHANS-1:0]       cause,
    input logic          [CHANS-1:0][ 5:0] tags,

    // GLOBAL
    output wt_dma_cfg_t         cfg,
    output logic                err_enable,
    output logic         [15:0] err_count,
    output logic         [15:0] err_time,
    input  wt_dma_stat_t        stat,

    // MSI-X TABLE
    output logic               table_write,
    output logic [ENTRY_W-1:0] table_entry,
    output logic               table_word,
    output logic [        7:0] table_be,
    output logic [       63:0] table_wdata,
    input  logic [       63:0] table_rdata,
    input  logic [VECTORS-1:0] pba
);

  // MAP
  localparam logic [13:0] H2C_BASE = 14'h1000;
  localparam logic [13:0] C2H_BASE = 14'h1100;
  localparam logic [13:0] GLOBAL_BASE = 14'h1200;
  localparam logic [13:0] TABLE_BASE = 14'h2000;
  localparam logic [13:0] PBA_BASE = 14'h2800;
  localparam int unsigned GLOBAL_WORDS = 9;

  // Channel register words
  localparam logic [2:0] R_RING_BASE = 3'd0;
  localparam logic [2:0] R_RING_SIZE = 3'd1;
  localparam logic [2:0] R_TAIL = 3'd2;
  localparam logic [2:0] R_HEAD = 3'd3;
  localparam logic [2:0] R_CONTROL = 3'd4;
  localparam logic [2:0] R_STATUS = 3'd5;
  localparam logic [2:0] R_WB_ADDR = 3'd6;
  localparam logic [2:0] R_IRQ = 3'd7;

  // Global register words
  localparam logic [3:0] G_TIMEOUT = 4'd0;
  localparam logic [3:0] G_QUARANTINE = 4'd1;
  localparam logic [3:0] G_TICK = 4'd2;
  localparam logic [3:0] G_QUOTA = 4'd3;
  localparam logic [3:0] G_ERR_IRQ = 4'd4;
  localparam logic [3:0] G_TAGS = 4'd5;
  localparam logic [3:0] G_CPL_DROPPED = 4'd6;
  localparam logic [3:0] G_TIMEOUTS = 4'd7;
  localparam logic [3:0] G_POISONED = 4'd8;

  // CONTROL bits
  localparam int unsigned C_RUN = 0;
  localparam int unsigned C_ABORT = 1;
  localparam int unsigned C_IRQ_EN = 2;
  localparam int unsigned C_WB_EN = 3;
  localparam int unsigned C_CLEAR = 4;

  localparam logic [3:0] RING_SIZE_MIN = 4'd4;

  // Reset values
  localparam logic [15:0] TIMEOUT_RESET = 16'd50;
  localparam logic [7:0] QUARANTINE_RESET = 8'd4;
  localparam logic [9:0] TICK_RESET = 10'd250;
  localparam logic [5:0] QUOTA_RESET = 6'd16;

  // ACCESS
  // Writes take effect and reads are answered in the cycle after the access.
  logic req_valid;
  logic req_write;
  logic [13:0] req_addr;
  logic [7:0] req_be;
  logic [63:0] req_data;

  assign req_valid = reg_req.valid;
  assign req_write = reg_req.write;
  assign req_addr = 14'(reg_req.addr);
  assign req_be = reg_req.be;
  assign req_data = reg_req.data;

  // DECODE
  logic hit_chan;
  logic [2:0] chan;
  logic [2:0] word;
  logic hit_global;
  logic [10:0] global_offset;
  logic [3:0] global_word;
  logic hit_table;
  logic hit_pba;
  logic [63:0] mask;
  logic low_written;
  logic chan_write;
  logic global_write;

  assign hit_chan = (req_addr[13:8] == H2C_BASE[13:8]) || (req_addr[13:8] == C2H_BASE[13:8]);
  assign chan = {req_addr[8], req_addr[7:6]};
  assign word = req_addr[5:3];
  assign global_offset = req_addr[13:3] - GLOBAL_BASE[13:3];
  assign hit_global = (req_addr >= GLOBAL_BASE) && (32'(global_offset) < GLOBAL_WORDS);
  assign global_word = global_offset[3:0];
  assign hit_table = (req_addr[13:8] == TABLE_BASE[13:8]) && (32'(req_addr[7:4]) < VECTORS);
  assign hit_pba = (req_addr[13:3] == PBA_BASE[13:3]);
  assign mask = {{32{req_be[4]}}, {32{req_be[0]}}};
  assign low_written = req_be[0];
  assign chan_write = req_valid && req_write && hit_chan;
  assign global_write = req_valid && req_write && hit_global;

  function automatic logic [63:0] merge(input logic [63:0] old, input logic [63:0] data,
                                        input logic [63:0] keep_mask);
    return (old & ~keep_mask) | (data & keep_mask);
  endfunction

  // CHANNEL REGISTERS
  logic [CHANS-1:0][31:0] irq_reg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base <= '0;
      ring_size <= {CHANS{RING_SIZE_MIN}};
      tail <= '0;
      run <= '0;
      irq_enable <= '0;
      wb_en <= '0;
      wb_addr <= '0;
      irq_reg <= {CHANS{32'd1}};
    end else if (chan_write) begin
      unique case (word)
        R_RING_BASE: begin
          ring_base[chan] <= merge(ring_base[chan], req_data, mask) & ~64'h3f;
        end
        R_RING_SIZE: begin
          if (low_written) begin
            ring_size[chan] <= (req_data[3:0] < RING_SIZE_MIN) ? RING_SIZE_MIN : req_data[3:0];
          end
        end
        R_TAIL: begin
          if (low_written) begin
            tail[chan] <= req_data[15:0];
          end
        end
        R_CONTROL: begin
          if (low_written) begin
            run[chan] <= req_data[C_RUN];
            irq_enable[chan] <= req_data[C_IRQ_EN];
            wb_en[chan] <= req_data[C_WB_EN];
          end
        end
        R_WB_ADDR: begin
          wb_addr[chan] <= merge(wb_addr[chan], req_data, mask) & ~64'h7;
        end
        R_IRQ: begin
          if (low_written) begin
            irq_reg[chan] <= req_data[31:0];
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int c = 0; c < CHANS; c++) begin
      irq_count[c] = irq_reg[c][15:0];
      irq_time[c]  = irq_reg[c][31:16];
    end
  end

  // Pulses to the channels
  // They are registered, so the channel state machines never see a port-to-flop path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_cmd  <= '0;
      clear_cmd  <= '0;
      head_we    <= '0;
      head_wdata <= '0;
    end else begin
      for (int c = 0; c < CHANS; c++) begin
        abort_cmd[c] <= chan_write && low_written && (word == R_CONTROL) && (chan == 3'(c))
            && req_data[C_ABORT];
        clear_cmd[c] <= chan_write && low_written && (word == R_CONTROL) && (chan == 3'(c))
            && req_data[C_CLEAR];
        head_we[c] <= chan_write && low_written && (word == R_HEAD) && (chan == 3'(c));
      end
      head_wdata <= req_data[15:0];
    end
  end

  // GLOBAL REGISTERS
  logic [32:0] err_irq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg.timeout <= TIMEOUT_RESET;
      cfg.quarantine <= QUARANTINE_RESET;
      cfg.tick <= TICK_RESET;
      cfg.quota <= QUOTA_RESET;
      err_irq <= 33'd1;
    end else if (global_write) begin
      unique case (global_word)
        G_TIMEOUT: begin
          if (low_written) begin
            cfg.timeout <= req_data[15:0];
          end
        end
        G_QUARANTINE: begin
          if (low_written) begin
            cfg.quarantine <= req_data[7:0];
          end
        end
        G_TICK: begin
          if (low_written) begin
            cfg.tick <= req_data[9:0];
          end
        end
        G_QUOTA: begin
          if (low_written) begin
            cfg.quota <= req_data[5:0];
          end
        end
        G_ERR_IRQ: begin
          err_irq <= 33'(merge({31'd0, err_irq}, req_data, mask));
        end
        default: ;
      endcase
    end
  end

  assign err_count = err_irq[15:0];
  assign err_time = err_irq[31:16];
  assign err_enable = err_irq[32];

  // MSI-X TABLE PORT
  assign table_write = req_valid && req_write && hit_table;
  assign table_entry = ENTRY_W'(req_addr[7:4]);
  assign table_word = req_addr[3];
  assign table_be = req_be;
  assign table_wdata = req_data;

  // READ DATA
  logic [63:0] chan_rdata;
  logic [63:0] global_rdata;
  logic [63:0] rdata;

  always_comb begin
    unique case (word)
      R_RING_BASE: chan_rdata = ring_base[chan];
      R_RING_SIZE: chan_rdata = {60'd0, ring_size[chan]};
      R_TAIL: chan_rdata = {48'd0, tail[chan]};
      R_HEAD: chan_rdata = {48'd0, head[chan]};
      R_CONTROL: chan_rdata = {60'd0, wb_en[chan], irq_enable[chan], 1'b0, run[chan]};
      R_STATUS: chan_rdata = {42'd0, tags[chan], 4'd0, cause[chan], 6'd0, state[chan]};
      R_WB_ADDR: chan_rdata = wb_addr[chan];
      default: chan_rdata = {32'd0, irq_reg[chan]};
    endcase
  end

  always_comb begin
    unique case (global_word)
      G_TIMEOUT: global_rdata = {48'd0, cfg.timeout};
      G_QUARANTINE: global_rdata = {56'd0, cfg.quarantine};
      G_TICK: global_rdata = {54'd0, cfg.tick};
      G_QUOTA: global_rdata = {58'd0, cfg.quota};
      G_ERR_IRQ: global_rdata = {31'd0, err_irq};
      G_TAGS: global_rdata = {50'd0, stat.quarantined, 2'd0, stat.live};
      G_CPL_DROPPED: global_rdata = {32'd0, stat.cpl_dropped};
      G_TIMEOUTS: global_rdata = {32'd0, stat.timeouts};
      G_POISONED: global_rdata = {32'd0, stat.poisoned};
      default: global_rdata = '0;
    endcase
  end

  always_comb begin
    rdata = '0;
    if (hit_chan) begin
      rdata = chan_rdata;
    end else if (hit_global) begin
      rdata = global_rdata;
    end else if (hit_table) begin
      rdata = table_rdata;
    end else if (hit_pba) begin
      rdata = 64'(pba);
    end
  end

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
    end else begin
      reg_rsp.valid <= req_valid;
      reg_rsp.data  <= (req_valid && !req_write) ? rdata : 64'd0;
    end
  end

  // ASSERTIONS
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |=> !reg_req.valid)
  else $error("wt_dma_regs: access valid for more than one cycle");

  a_answer :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |=> reg_rsp.valid)
  else $error("wt_dma_regs: access not answered");

  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid |-> (reg_req.addr[2:0] == 3'd0)
      && (reg_req.be == 8'h0f || reg_req.be == 8'hf0 || reg_req.be == 8'hff))
  else $error("wt_dma_regs: unaligned access or unsupported byte enables");

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |-> $past(reg_req.valid))
  else $error("wt_dma_regs: answer without an access");

endmodule
