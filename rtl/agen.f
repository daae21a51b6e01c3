rtl/agen/nh_agen_pkg.sv
rtl/agen/nh_agen_meta.sv
rtl/agen/nh_agen_hint.sv
rtl/agen/nh_agen.sv
