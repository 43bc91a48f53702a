`verilator_config
coverage_off -file "*dv/unit/*/tb_*"
coverage_off -file "*/macros/fake*"
