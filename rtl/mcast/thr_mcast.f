mcast/thr_lane_fifo.sv
mcast/thr_mcast.sv
