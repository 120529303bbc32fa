rtl/hrt_pkg.sv
rtl/hrt_config_pkg.sv
rtl/hrt_sync.sv
rtl/hrt_reset_sync.sv
rtl/hrt_ram_sp.sv
rtl/hrt_divider.sv
rtl/hrt_pi_loop.sv
rtl/hrt_rail_model.sv
rtl/hrt_rail_rank.sv
rtl/hrt_rail_loop.sv
rtl/hrt_rail_guard.sv
rtl/hrt_droop_agent.sv
rtl/hrt_actuator_search.sv
rtl/hrt_actuator_step.sv
rtl/hrt_actuator_pstate.sv
rtl/hrt_actuator_levels.sv
rtl/hrt_actuator_slots.sv
rtl/hrt_actuator.sv
rtl/hrt_config_shadow.sv
rtl/hrt_config_active.sv
rtl/hrt_config_regs.sv
rtl/hrt_config_check.sv
rtl/hrt_config_port.sv
rtl/hrt_config.sv
rtl/hrt_sequencer.sv
rtl/hrt_estimator_counters.sv
rtl/hrt_estimator_leakage.sv
rtl/hrt_estimator_scale.sv
rtl/hrt_estimator_mac.sv
rtl/hrt_estimator_post.sv
rtl/hrt_activity_estimator.sv
rtl/hrt_calibration_rail.sv
rtl/hrt_calibration.sv
rtl/hrt_limit_sample.sv
rtl/hrt_limit_package.sv
rtl/hrt_limit_controller.sv
rtl/hrt_thermal_levels.sv
rtl/hrt_thermal_limiter.sv
rtl/hrt_allocator_search.sv
rtl/hrt_allocator_bank.sv
rtl/hrt_allocator.sv
rtl/hrt_ramp_pkg.sv
rtl/hrt_ramp_blame.sv
rtl/hrt_ramp_reclaim.sv
rtl/hrt_ramp_grant.sv
rtl/hrt_ramp_clamp.sv
rtl/hrt_ramp_limiter.sv
rtl/hrt_monitor_log.sv
rtl/hrt_monitor_counters.sv
rtl/hrt_monitor.sv
rtl/hrt_pmc.sv
