+incdir+rtl
+incdir+dv/model
dv/model/mto_model_pkg.sv
