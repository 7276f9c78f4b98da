rtl/ingress/okr_rx_acct.sv
rtl/ingress/okr_rx_credit.sv
rtl/ingress/okr_rx_order.sv
rtl/ingress/okr_ingress.sv
