// Stand-in for the queue side of the order unit, whose pins go to a box.
module wt_ord_queue
  import wt_pkg::*;
  import wt_ord_pkg::*;
#(
    parameter wt_cfg_t CFG       = WT_CFG_FULL,
    parameter type     fire_t    = wt_fire_t,
    parameter type     story_t   = wt_story_rec_t,
    parameter type     verdict_t = wt_verdict_t,
    parameter type     twr_t     = wt_twr_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  fire_t         [WT_LANES-1:0] fire,
    input  story_t        [WT_LANES-1:0] story,
    input  verdict_t      [WT_LANES-1:0] verdict,
    input  twr_t                         twr,
    input  wt_ver_t                      ver,
    input  wt_stamp_t                    cycle,
    input  wt_story_t                    newest,
    input  wt_tod_t       [WT_LANES-1:0] hist_tod,
    output logic                         first_soon,
    output logic                         first_head_valid,
    output wt_ord_entry_t                first_head,
    output wt_ord_shape_t                first_head_shape,
    output wt_story_t     [         1:0] first_head_story,
    output logic          [WT_LANES-1:0] first_bypass_valid,
    output wt_ord_entry_t [WT_LANES-1:0] first_bypass,
    input  wt_ord_shape_t [WT_LANES-1:0] first_bypass_shape,
    input  wt_ord_take_e                 first_take,
    output logic                         further_head_valid,
    output wt_ord_entry_t                further_head,
    output wt_story_t     [         1:0] further_head_story,
    input  logic                         further_pop,
    output logic                         further_new_valid,
    output logic                         further_new_lane,
    output wt_ord_entry_t [WT_LANES-1:0] further_lane_new,
    input  logic                         further_take_new,
    output logic          [WT_LANES-1:0] log_valid,
    output wt_event_t     [WT_LANES-1:0] log_event,
    output logic          [WT_LANES-1:0] log_pending,
    output logic          [WT_LANES-1:0] overflow_valid,
    output wt_event_t     [WT_LANES-1:0] overflow_event,
    output logic          [WT_LANES-1:0] full_valid,
    output wt_event_t     [WT_LANES-1:0] full_event,
    output logic                         stale_valid,
    output wt_event_t                    stale_event,
    output logic                         stale_further_valid,
    output wt_event_t                    stale_further_event,
    output logic          [WT_RULES-1:0] rearm,
    output wt_busy_t                     busy
);

  // BOXES
  if (CFG != WT_CFG_FULL ||
      type(fire_t) != type(wt_fire_t) ||
      type(story_t) != type(wt_story_rec_t) ||
      type(verdict_t) != type(wt_verdict_t) ||
      type(twr_t) != type(wt_twr_t)) begin : g_parameters
    $error("wt_ord_queue: no box for these parameters");
  end

  wt_ord_queue_box u_box (
      .clk(clk),
      .rst_n(rst_n),
      .fire(fire),
      .story(story),
      .verdict(verdict),
      .twr(twr),
      .ver(ver),
      .cycle(cycle),
      .newest(newest),
      .hist_tod(hist_tod),
      .first_soon(first_soon),
      .first_head_valid(first_head_valid),
      .first_head(first_head),
      .first_head_shape(first_head_shape),
      .first_head_story(first_head_story),
      .first_bypass_valid(first_bypass_valid),
      .first_bypass(first_bypass),
      .first_bypass_shape(first_bypass_shape),
      .first_take(first_take),
      .further_head_valid(further_head_valid),
      .further_head(further_head),
      .further_head_story(further_head_story),
      .further_pop(further_pop),
      .further_new_valid(further_new_valid),
      .further_new_lane(further_new_lane),
      .further_lane_new(further_lane_new),
      .further_take_new(further_take_new),
      .log_valid(log_valid),
      .log_event(log_event),
      .log_pending(log_pending),
      .overflow_valid(overflow_valid),
      .overflow_event(overflow_event),
      .full_valid(full_valid),
      .full_event(full_event),
      .stale_valid(stale_valid),
      .stale_event(stale_event),
      .stale_further_valid(stale_further_valid),
      .stale_further_event(stale_further_event),
      .rearm(rearm),
      .busy(busy)
  );

endmodule
