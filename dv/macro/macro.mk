# Self-test of the ASAP7 macro models against plain arrays, two-state with random stale outputs.
TESTS += unit_macro_models
run_unit_macro_models:
	dv/scripts/vtest.sh unit_macro_models tb_macro_models -f dv/macro/files.f \
	  dv/macro/tb_macro_models.sv -- +seed=3 +km_macro_random
