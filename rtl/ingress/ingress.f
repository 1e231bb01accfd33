rtl/ingress/tmb_framer_check.sv
rtl/ingress/tmb_packet_store.sv
rtl/ingress/tmb_framer.sv
