+incdir+dv
-f dv/models/models.f
-f dv/checkers/common.f
-f dv/checkers/regs.f
-f dv/checkers/tod.f
-f dv/checkers/servo.f
-f dv/checkers/exch.f
-f dv/checkers/ddmtd.f
-f dv/checkers/rxts.f
-f dv/checkers/txts.f
