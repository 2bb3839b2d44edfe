rtl/auto/sm_auto_chk.sv
rtl/auto/sm_auto_galois_chk.sv
