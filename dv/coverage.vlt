// Coverage builds (COVERAGE=1): instrument the RTL only; the benches and models under dv/ carry
// no coverage points. RTL exclusions, each with its reason, are in dv/coverage_waivers.txt.
`verilator_config
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
