-f rtl/asap7_models.f
-f dv/unit/misr/misr.f
