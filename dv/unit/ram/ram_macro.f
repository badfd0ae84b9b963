-f rtl/asap7_models.f
-f dv/unit/ram/ram.f
