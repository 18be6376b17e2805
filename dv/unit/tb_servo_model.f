-f dv/model/model.f
