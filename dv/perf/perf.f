dv/perf/sm_perf_mon.sv
