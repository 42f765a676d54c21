`verilator_config
// Coverage builds measure the design alone. Checkers, binds, the macro models
// and the testbenches add points that the report would drop anyway, and each
// point lengthens the build.

coverage_off -file "*rtl/assert/*"
coverage_off -file "*rtl/*/*_chk.sv"
coverage_off -file "*rtl/*/*_bind.sv"
coverage_off -file "*rtl/common/fake*"
coverage_off -file "*dv/unit/*"
