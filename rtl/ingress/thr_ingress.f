ingress/thr_policer.sv
ingress/thr_knockout.sv
ingress/thr_ingress_fifo.sv
ingress/thr_ingress.sv
ingress/thr_ingress_port.sv
