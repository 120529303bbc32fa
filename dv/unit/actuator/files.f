rtl/hrt_pkg.sv
rtl/hrt_sync.sv
rtl/hrt_actuator_search.sv
rtl/hrt_actuator_step.sv
rtl/hrt_actuator_pstate.sv
rtl/hrt_actuator_levels.sv
rtl/hrt_actuator_slots.sv
rtl/hrt_actuator.sv
dv/unit/actuator/tb_hrt_actuator.sv
