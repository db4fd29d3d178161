TESTS += test-tables

TABLES_BUILD := $(BUILD)/tables

test-tables:
	mkdir -p $(TABLES_BUILD)
	verilator --binary -j 4 -Wall -Wno-fatal --Mdir $(TABLES_BUILD)/obj --top-module tb_tables \
		rtl/pkg/sfec_pkg.sv rtl/pkg/sfec_tables_pkg.sv dv/unit/tables/tb_tables.sv \
		> $(TABLES_BUILD)/build.log 2>&1 || (cat $(TABLES_BUILD)/build.log; exit 1)
	$(TABLES_BUILD)/obj/Vtb_tables > $(TABLES_BUILD)/dump.txt
	python3 dv/unit/tables/check_tables.py $(TABLES_BUILD)/dump.txt
