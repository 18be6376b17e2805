-f dv/model/model.f
-CFLAGS -O0
