rtl/hrt_pkg.sv
rtl/hrt_divider.sv
rtl/hrt_estimator_counters.sv
rtl/hrt_estimator_leakage.sv
rtl/hrt_estimator_scale.sv
rtl/hrt_estimator_mac.sv
rtl/hrt_estimator_post.sv
rtl/hrt_activity_estimator.sv
rtl/hrt_calibration_rail.sv
rtl/hrt_calibration.sv
dv/unit/estimator/tb_hrt_activity_estimator.sv
