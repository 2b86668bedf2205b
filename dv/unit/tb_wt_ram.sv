// Unit testbench of the RAM wrappers, random accesses checked against an array per wrapper.
module tb_wt_ram;

  localparam int CYCLES = 40000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Large single-port RAM with registered inputs, small one without
  localparam int SP_BIG_DEPTH = 8192;
  localparam int SP_BIG_WIDTH = 64;
  localparam int SP_SMALL_DEPTH = 1024;
  localparam int SP_SMALL_WIDTH = 36;
  localparam int RF_BIG_DEPTH = 8192;
  localparam int RF_BIG_WIDTH = 64;
  localparam int RF_SMALL_DEPTH = 128;
  localparam int RF_SMALL_WIDTH = 64;
  localparam int TC_DEPTH = 64;
  localparam int TC_WIDTH = 90;
  localparam int TR_DEPTH = 128;  // a single macro row
  localparam int TR_WIDTH = 64;

  logic                              sp_big_en;
  logic                              sp_big_we;
  logic [  $clog2(SP_BIG_DEPTH)-1:0] sp_big_addr;
  logic [          SP_BIG_WIDTH-1:0] sp_big_wdata;
  logic [          SP_BIG_WIDTH-1:0] sp_big_rdata;
  logic                              sp_small_en;
  logic                              sp_small_we;
  logic [$clog2(SP_SMALL_DEPTH)-1:0] sp_small_addr;
  logic [        SP_SMALL_WIDTH-1:0] sp_small_wdata;
  logic [        SP_SMALL_WIDTH-1:0] sp_small_rdata;
  logic                              rf_big_we;
  logic [  $clog2(RF_BIG_DEPTH)-1:0] rf_big_waddr;
  logic [          RF_BIG_WIDTH-1:0] rf_big_wdata;
  logic                              rf_big_re;
  logic [  $clog2(RF_BIG_DEPTH)-1:0] rf_big_raddr;
  logic [          RF_BIG_WIDTH-1:0] rf_big_rdata;
  logic                              rf_small_we;
  logic [$clog2(RF_SMALL_DEPTH)-1:0] rf_small_waddr;
  logic [        RF_SMALL_WIDTH-1:0] rf_small_wdata;
  logic                              rf_small_re;
  logic [$clog2(RF_SMALL_DEPTH)-1:0] rf_small_raddr;
  logic [        RF_SMALL_WIDTH-1:0] rf_small_rdata;
  logic                              tc_we;
  logic [      $clog2(TC_DEPTH)-1:0] tc_waddr;
  logic [              TC_WIDTH-1:0] tc_wdata;
  logic                              tc_re;
  logic [      $clog2(TC_DEPTH)-1:0] tc_raddr;
  logic [              TC_WIDTH-1:0] tc_rdata;
  logic                              tr_we;
  logic [      $clog2(TR_DEPTH)-1:0] tr_waddr;
  logic [              TR_WIDTH-1:0] tr_wdata;
  logic                              tr_re;
  logic [      $clog2(TR_DEPTH)-1:0] tr_raddr;
  logic [              TR_WIDTH-1:0] tr_rdata;

  wt_ram_sp #(
      .DEPTH(SP_BIG_DEPTH),
      .WIDTH(SP_BIG_WIDTH),
      .READ_LATENCY(2)
  ) u_sp_big (
      .clk(clk),
      .rst_n(rst_n),
      .en(sp_big_en),
      .we(sp_big_we),
      .addr(sp_big_addr),
      .wdata(sp_big_wdata),
      .rdata(sp_big_rdata)
  );

  wt_ram_sp #(
      .DEPTH(SP_SMALL_DEPTH),
      .WIDTH(SP_SMALL_WIDTH)
  ) u_sp_small (
      .clk(clk),
      .rst_n(rst_n),
      .en(sp_small_en),
      .we(sp_small_we),
      .addr(sp_small_addr),
      .wdata(sp_small_wdata),
      .rdata(sp_small_rdata)
  );

  wt_ram_1r1w #(
      .DEPTH(RF_BIG_DEPTH),
      .WIDTH(RF_BIG_WIDTH),
      .READ_LATENCY(2)
  ) u_rf_big (
      .clk(clk),
      .rst_n(rst_n),
      .we(rf_big_we),
      .waddr(rf_big_waddr),
      .wdata(rf_big_wdata),
      .re(rf_big_re),
      .raddr(rf_big_raddr),
      .rdata(rf_big_rdata)
  );

  wt_ram_1r1w #(
      .DEPTH(RF_SMALL_DEPTH),
      .WIDTH(RF_SMALL_WIDTH)
  ) u_rf_small (
      .clk(clk),
      .rst_n(rst_n),
      .we(rf_small_we),
      .waddr(rf_small_waddr),
      .wdata(rf_small_wdata),
      .re(rf_small_re),
      .raddr(rf_small_raddr),
      .rdata(rf_small_rdata)
  );

  wt_ram_2clk #(
      .DEPTH(TC_DEPTH),
      .WIDTH(TC_WIDTH)
  ) u_tc (
      .wclk(clk),
      .we(tc_we),
      .waddr(tc_waddr),
      .wdata(tc_wdata),
      .rclk(clk),
      .rrst_n(rst_n),
      .re(tc_re),
      .raddr(tc_raddr),
      .rdata(tc_rdata)
  );

  wt_ram_2clk #(
      .DEPTH(TR_DEPTH),
      .WIDTH(TR_WIDTH)
  ) u_tr (
      .wclk(clk),
      .we(tr_we),
      .waddr(tr_waddr),
      .wdata(tr_wdata),
      .rclk(clk),
      .rrst_n(rst_n),
      .re(tr_re),
      .raddr(tr_raddr),
      .rdata(tr_rdata)
  );

  // REFERENCE
  // Words never written are not checked, so the arrays start unknown like the RAMs.
  typedef logic [127:0] word_t;

  word_t sp_big_mem[int];
  word_t sp_small_mem[int];
  word_t rf_big_mem[int];
  word_t rf_small_mem[int];
  word_t tc_mem[int];
  word_t tr_mem[int];

  // expected read data by the cycle it must appear in
  word_t expect_data[string][longint];

  int errors = 0;
  int checks = 0;
  longint cycle = 0;

  function automatic void expect_read(string name, word_t mem[int], int addr, int latency);
    if (mem.exists(addr)) begin
      expect_data[name][cycle+latency] = mem[addr];
    end
  endfunction

  function automatic void check(string name, word_t got, int width);
    if (expect_data.exists(name) && expect_data[name].exists(cycle)) begin
      word_t mask;
      mask = (word_t'(1) << width) - 1;
      checks++;
      if ((got & mask) !== (expect_data[name][cycle] & mask)) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR cycle %0d %s read %h, expected %h", cycle, name, got & mask,
                   expect_data[name][cycle] & mask);
        end
      end
      expect_data[name].delete(cycle);
    end
  endfunction

  function automatic word_t random_word();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // STIMULUS
  // Addresses come from a small window now and then, so reads meet recent writes.
  function automatic int pick(int depth);
    if ($urandom_range(0, 3) == 0) begin
      return $urandom_range(0, 15);
    end
    return $urandom_range(0, depth - 1);
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      check("sp_big", word_t'(sp_big_rdata), SP_BIG_WIDTH);
      check("sp_small", word_t'(sp_small_rdata), SP_SMALL_WIDTH);
      check("rf_big", word_t'(rf_big_rdata), RF_BIG_WIDTH);
      check("rf_small", word_t'(rf_small_rdata), RF_SMALL_WIDTH);
      check("tc", word_t'(tc_rdata), TC_WIDTH);
      check("tr", word_t'(tr_rdata), TR_WIDTH);
    end

    // single port: a read is held in the output until the next read
    sp_big_en = $urandom_range(0, 2) != 0;
    sp_big_we = $urandom_range(0, 1) == 1;
    sp_big_addr = pick(SP_BIG_DEPTH);
    sp_big_wdata = random_word();
    if (sp_big_en && sp_big_we) begin
      sp_big_mem[int'(sp_big_addr)] = word_t'(sp_big_wdata);
    end else if (sp_big_en) begin
      expect_read("sp_big", sp_big_mem, int'(sp_big_addr), 2);
    end

    sp_small_en = $urandom_range(0, 2) != 0;
    sp_small_we = $urandom_range(0, 1) == 1;
    sp_small_addr = pick(SP_SMALL_DEPTH);
    sp_small_wdata = random_word();
    if (sp_small_en && sp_small_we) begin
      sp_small_mem[int'(sp_small_addr)] = word_t'(sp_small_wdata);
    end else if (sp_small_en) begin
      expect_read("sp_small", sp_small_mem, int'(sp_small_addr), 1);
    end

    // one write and one read port: a read in the cycle of a write to its word sees the old word
    rf_big_we = $urandom_range(0, 1) == 1;
    rf_big_waddr = pick(RF_BIG_DEPTH);
    rf_big_wdata = random_word();
    rf_big_re = $urandom_range(0, 2) != 0;
    rf_big_raddr = pick(RF_BIG_DEPTH);
    if (rf_big_re) begin
      expect_read("rf_big", rf_big_mem, int'(rf_big_raddr), 2);
    end
    if (rf_big_we) begin
      rf_big_mem[int'(rf_big_waddr)] = word_t'(rf_big_wdata);
    end

    rf_small_we = $urandom_range(0, 1) == 1;
    rf_small_waddr = pick(RF_SMALL_DEPTH);
    rf_small_wdata = random_word();
    rf_small_re = $urandom_range(0, 2) != 0;
    rf_small_raddr = pick(RF_SMALL_DEPTH);
    if (rf_small_re) begin
      expect_read("rf_small", rf_small_mem, int'(rf_small_raddr), 1);
    end
    if (rf_small_we) begin
      rf_small_mem[int'(rf_small_waddr)] = word_t'(rf_small_wdata);
    end

    // two clocks on one clock here: the FIFO never reads the word it writes
    tc_we = $urandom_range(0, 1) == 1;
    tc_waddr = pick(TC_DEPTH);
    tc_wdata = random_word();
    tc_re = $urandom_range(0, 2) != 0;
    tc_raddr = pick(TC_DEPTH);
    if (tc_we && tc_re && tc_waddr == tc_raddr) begin
      tc_re = 1'b0;
    end
    if (tc_re) begin
      expect_read("tc", tc_mem, int'(tc_raddr), 1);
    end
    if (tc_we) begin
      tc_mem[int'(tc_waddr)] = word_t'(tc_wdata);
    end

    tr_we = $urandom_range(0, 1) == 1;
    tr_waddr = pick(TR_DEPTH);
    tr_wdata = random_word();
    tr_re = $urandom_range(0, 2) != 0;
    tr_raddr = pick(TR_DEPTH);
    if (tr_we && tr_re && tr_waddr == tr_raddr) begin
      tr_re = 1'b0;
    end
    if (tr_re) begin
      expect_read("tr", tr_mem, int'(tr_raddr), 1);
    end
    if (tr_we) begin
      tr_mem[int'(tr_waddr)] = word_t'(tr_wdata);
    end

    if (!rst_n) begin
      sp_big_en = 1'b0;
      sp_small_en = 1'b0;
      rf_big_we = 1'b0;
      rf_big_re = 1'b0;
      rf_small_we = 1'b0;
      rf_small_re = 1'b0;
      tc_we = 1'b0;
      tc_re = 1'b0;
      tr_we = 1'b0;
      tr_re = 1'b0;
      sp_big_mem.delete();
      sp_small_mem.delete();
      rf_big_mem.delete();
      rf_small_mem.delete();
      tc_mem.delete();
      tr_mem.delete();
    end
    cycle++;
  end

  // MAIN
  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(negedge clk);
    if (checks < CYCLES) begin
      errors++;
      $display("ERROR only %0d reads checked", checks);
    end
    if (errors == 0) begin
      $display("PASS tb_wt_ram (%0d reads checked)", checks);
      $finish;
    end else begin
      $display("FAIL tb_wt_ram: %0d errors", errors);
      $fatal(1, "tb_wt_ram failed");
    end
  end

endmodule
