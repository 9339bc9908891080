rtl/health/dcf_health_pkg.sv
rtl/health/dcf_health_queue.sv
rtl/health/dcf_health_counts.sv
rtl/health/dcf_health_refresh.sv
rtl/health/dcf_health_retire.sv
rtl/health/dcf_health_lost.sv
rtl/health/dcf_health.sv
