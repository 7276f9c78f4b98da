-f rtl/ingress/ingress.f
-f rtl/inbuf/inbuf.f
-f rtl/route/route.f
-f rtl/switch/switch.f
-f rtl/output/output.f
-f rtl/csr/csr.f
-f rtl/top/top.f
