`verilator_config
// =============================================================================
// coverage.vlt : coverage points of the coverage builds, rtl/ and cover plans
// =============================================================================

// The report reads the line and branch points of rtl/ and the cover
// properties of the two plan files only, so the testbench code gets none
coverage_off -file "dv/*"
coverage_on -file "dv/tb/tb_cover.sv"
coverage_on -file "dv/tb_b/tb_b_cover.sv"
