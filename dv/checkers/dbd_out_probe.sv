// Internal signals of dbd_out that meet_out places its requests against.
module dbd_out_probe #(
    parameter int NV = 8
) (
    input logic rel_any,
    input logic rel_evt_valid,
    input logic rel_evt_ok,
    input logic reg_access,
    input logic aw_load,
    input logic evt0_valid,
    input logic [NV-1:0] set_drop,
    input logic [NV-1:0] ring_halted,
    input logic [NV-1:0] restart_pend,
    input logic [NV-1:0] queue_nonempty,
    input logic [NV*2-1:0] s_valid,
    input logic [NV*2-1:0] s_all,
    input logic [NV*4-1:0] s0_wait,
    input logic start_valid,
    input logic [2:0] start_vno,
    input logic [6:0] start_desc,
    input logic resp_valid,
    input logic resp_err,
    input logic [2:0] resp_vno,
    input logic pick_start,
    input logic [2:0] pick_vno,
    input logic [6:0] store_raddr
);

  // No assertion here. meet_out reads these ports, so the bind below is the only place that
  // names the signals inside out.

endmodule

bind dbd_out dbd_out_probe u_out_probe (
    .rel_any(u_track.rel_any),
    .rel_evt_valid(u_track.rel_evt_valid),
    .rel_evt_ok(u_track.rel_evt_ok),
    .reg_access(u_regs.reg_access),
    .aw_load(u_axi.aw_load),
    .evt0_valid(u_stats.evt0_valid),
    .set_drop(u_regs.set_drop),
    .ring_halted(u_track.ring_halted),
    .restart_pend(u_track.restart_pend),
    .queue_nonempty(queue_nonempty),
    .s_valid({
      u_track.s_valid[7],
      u_track.s_valid[6],
      u_track.s_valid[5],
      u_track.s_valid[4],
      u_track.s_valid[3],
      u_track.s_valid[2],
      u_track.s_valid[1],
      u_track.s_valid[0]
    }),
    .s_all({
      u_track.s_all[7],
      u_track.s_all[6],
      u_track.s_all[5],
      u_track.s_all[4],
      u_track.s_all[3],
      u_track.s_all[2],
      u_track.s_all[1],
      u_track.s_all[0]
    }),
    .s0_wait({
      u_track.s0_wait[7],
      u_track.s0_wait[6],
      u_track.s0_wait[5],
      u_track.s0_wait[4],
      u_track.s0_wait[3],
      u_track.s0_wait[2],
      u_track.s0_wait[1],
      u_track.s0_wait[0]
    }),
    .start_valid(u_track.start_valid),
    .start_vno(u_track.start_vno),
    .start_desc(u_track.start_desc),
    .resp_valid(u_track.resp_valid),
    .resp_err(u_track.resp_err),
    .resp_vno(u_track.resp_vno),
    .pick_start(u_rec.pick_start),
    .pick_vno(u_rec.pick_vno),
    .store_raddr(u_rec.store_raddr)
);
