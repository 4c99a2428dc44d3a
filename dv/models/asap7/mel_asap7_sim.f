// macro build of the product with the macro models, for lint, elaboration and simulation
-f rtl/mel_asap7.f
-f dv/models/asap7/asap7.f
