// Gearbox checks bound into the gearbox for its testbench

bind al_gearbox al_gearbox_watch u_watch (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cw             (i_cw),
    .i_cw_valid       (i_cw_valid),
    .i_cw_ready       (o_cw_ready),
    .i_go             (i_go),
    .i_go_lane        (i_go_lane),
    .i_go_parity      (i_go_parity),
    .i_abort          (i_abort),
    .i_slots          (o_slots),
    .i_frame_start    (o_frame_start),
    .i_rmarker        (o_rmarker),
    .i_rmarker_lane   (o_rmarker_lane),
    .i_last           (o_last),
    .i_last_lane      (o_last_lane),
    .i_last_parity    (o_last_parity),
    .i_underrun       (o_underrun),
    .i_underrun_parity(o_underrun_parity)
);
