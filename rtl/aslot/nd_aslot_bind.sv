// Attaches the slot checker to every arithmetic slot.
bind nd_aslot nd_aslot_checker u_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .e1_valid    (io.e1_valid),
    .e1_opcode   (io.e1_op.opcode),
    .en_e2       (io.en_e2),
    .en_e3       (io.en_e3),
    .en_e4       (io.en_e4),
    .en_c        (io.en_c),
    .rdy_e2      (io.rdy_e2),
    .rdy_e3      (io.rdy_e3),
    .rdy_e4      (io.rdy_e4),
    .res_c_guard (io.res_c[AccW-1:Xlen]),
    .flags_c     (io.flags_c),
    .e1_kind     (e1_kind),
    .e1_lane_kind(e1_lane_kind),
    .kind_e2     (kind_e2),
    .kind_e4     (kind_e4),
    .e1_mac      (e1_mac)
);
