-f rtl/asap7_models.f
-f dv/unit/diag/diag.f
