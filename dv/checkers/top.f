gdv_top_chk.sv
+incdir+../formal
../formal/gdv_top_prop.sv
