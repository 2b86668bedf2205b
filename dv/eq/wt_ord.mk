# Part runs of the order unit. Each part gets the defaults of its parameters.
EQ_BOXES_wt_ord := wt_ord_queue wt_ord_stream wt_ord_unret
