// Port record of wt_top, shared by the recorder of the two-state run and the replay bench.
package wt_replay_pkg;
  import wt_pkg::*;

  // Half periods of the top-level harness, in picoseconds
  localparam int unsigned LINE_HALF_PS = 1280;
  localparam int unsigned HOST_HALF_PS = 2000;

  typedef struct packed {
    logic rst_line_n;
    logic rst_host_n;
    logic [63:0] rx0_tdata;
    logic [7:0] rx0_tkeep;
    logic rx0_tvalid;
    logic rx0_tlast;
    logic rx0_tuser;
    logic [63:0] rx1_tdata;
    logic [7:0] rx1_tkeep;
    logic rx1_tvalid;
    logic rx1_tlast;
    logic rx1_tuser;
    logic ord_tready;
    wt_tod_t tod;
    logic kill;
    wt_req_beat_t cq;
    logic cc_ready;
    logic rq_ready;
    wt_cpl_beat_t rc;
    wt_credit_t credit;
    wt_link_t link;
    logic h2c1_ready;
    logic h2c2_ready;
    logic h2c3_ready;
    wt_fifo_t c2h2;
    wt_fifo_t c2h3;
  } inputs_t;

  typedef struct packed {
    logic rx0_tready;
    logic rx1_tready;
    logic [63:0] ord_tdata;
    logic [7:0] ord_tkeep;
    logic ord_tvalid;
    logic ord_tlast;
    logic ord_tuser;
    logic cq_ready;
    wt_cpl_beat_t cc;
    wt_req_beat_t rq;
    logic rc_ready;
    wt_fifo_t h2c1;
    wt_fifo_t h2c2;
    wt_fifo_t h2c3;
    logic c2h2_ready;
    logic c2h3_ready;
  } outputs_t;

endpackage
