`verilator_config
// count the shipped RTL only; the cover properties of the bound checkers are kept
coverage_off -file "dv/*"
