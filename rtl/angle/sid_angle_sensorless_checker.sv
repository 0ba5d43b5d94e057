module sid_angle_sensorless_checker
  import sid_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active,
    input logic rearm,
    input logic sample_event,
    input sid_sl_mode_e mode,
    input logic run,
    input logic valid,
    input logic lost,
    input logic evt_mode,
    input logic evt_lost,
    input sid_angle_t offset,
    input sid_omega_t forced_omega
);

  // history for the properties
  logic reset_before;
  sid_sl_mode_e mode_before;
  logic sample_before;
  sid_omega_t forced_omega_before;
  logic active_before;
  logic rearm_before;
  logic lost_before;
  logic [ANGLE_W-1:0] offset_size;
  logic [ANGLE_W-1:0] offset_size_before;

  assign offset_size = offset[ANGLE_W-1] ? -offset : offset;

  always_ff @(posedge clk_i) begin
    reset_before <= !rst_ni;
    mode_before <= mode;
    sample_before <= sample_event;
    forced_omega_before <= forced_omega;
    active_before <= active;
    rearm_before <= rearm;
    lost_before <= lost;
    offset_size_before <= offset_size;
  end

  // the mode moves at sample events, apart from the enable, disable, park and re-arm
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_before && (mode != mode_before) |->
      sample_before || !active_before || rearm_before || (mode_before == SL_OFF))
  else $error("mode changed from %0d to %0d outside a sample event", mode_before, mode);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_before && (mode != mode_before) && ((mode == SL_OBSERVER) || (mode == SL_LOST)) |->
      sample_before && active_before && !rearm_before)
  else $error("mode %0d entered outside a sample event", mode);

  // the forced speed moves at sample events and restarts only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_before && (forced_omega != forced_omega_before) |->
      sample_before || rearm_before || (mode_before == SL_OFF))
  else $error("forced speed changed outside a sample event");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_before && (mode == SL_OFF) && (mode_before != SL_OFF) |-> !active_before)
  else $error("mode OFF entered while active");

  // one fault pulse and one event per entry into LOST
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_before |-> (lost == ((mode == SL_LOST) && (mode_before != SL_LOST))))
  else $error("fault pulse off the entry into LOST");

  assert property (@(posedge clk_i) disable iff (!rst_ni) lost_before |-> !lost)
  else $error("fault pulse longer than one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_lost == lost)
  else $error("evt_sl_lost apart from the fault pulse");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_before |-> (evt_mode == (mode != mode_before)))
  else $error("evt_sl_mode apart from a mode change");

  // slot held restarted and no angle where the mode has none
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mode == SL_OFF) || (mode == SL_LOST) |-> !run)
  else $error("observer slot running in mode %0d", mode);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid == ((mode == SL_FORCED) || (mode == SL_OBSERVER)))
  else $error("angle valid %0b in mode %0d", valid, mode);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (mode == SL_LOST) |-> !valid)
  else $error("angle valid in LOST");

  // the offset only shrinks while the observer angle is in use
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !reset_before && (mode == SL_OBSERVER) && (mode_before == SL_OBSERVER) |->
      (offset_size <= offset_size_before))
  else $error("offset grew while observing");

endmodule
