COV_BUILD := $(BUILD)/coverage
COV_DATA := $(COV_BUILD)/data
COV_TOP_OBJ := $(COV_BUILD)/top
COV_RESULT := $(RESULTS)/coverage.txt
COV_WAIVERS := dv/coverage_waivers.txt
COV_FLAGS := --coverage-line --coverage-user

# Split the generated functions to avoid one coverage setup function with every point in it, which the C++
# compiler takes many minutes over even at -O0.
COV_FLAGS += --output-split-cfuncs 1000

# lines of the testbenches and macro models are not counted
COV_FLAGS += $(COV_BUILD)/testbench.vlt

define COV_TESTBENCH_VLT
`verilator_config
coverage_off -file "*dv/unit/*/tb_*"
coverage_off -file "*/macros/fake*"
endef

COV_NICE := nice -n 10

COV_LINE_GOAL := 90
COV_BRANCH_GOAL := 90
COV_MAKE := $(MAKE) --no-print-directory -f Makefile $(if $(filter dv/coverage.mk,$(shell grep -o 'dv/coverage.mk' Makefile)),,-f dv/coverage.mk)

# unit of every rtl file, from the per-unit file lists
COV_UNITS := common ingress tracker flush sched route regs outbound drain
COV_UNIT_MAP := $(foreach unit,$(COV_UNITS),$(addprefix rtl/,$(addsuffix =$(unit),$(filter %.sv,$(shell cat rtl/$(unit).f))))) \
  rtl/gdv_top.sv=top $(addsuffix =ram_map,$(wildcard rtl/asap7/*.sv))

# The harness owns its context and never writes coverage, so a bound module does it from a final block. Each
# context writes its own file because a test can run the block twice in one process.
define COV_DUMP_SV
module gdv_coverage_dump;
  string test_name = "run";
  int seed = 0;

  initial begin
    void'($$value$$plusargs("test=%s", test_name));
    void'($$value$$plusargs("seed=%d", seed));
  end

  final begin
    string path;
    path = $$sformatf("$(abspath $(COV_DATA))/top_%s_%0d", test_name, seed);
    $$c("{ static int count = 0; vlSymsp->_vm_contextp__->coveragep()->write(", path,
       " + \"_\" + std::to_string(count++) + \".dat\"); }");
  end
endmodule

bind gdv_tb_top gdv_coverage_dump u_coverage_dump ();
endef

# summary of the merged points, per rtl file and unit, with the waivers applied
define COV_SUMMARY_AWK
function project_path(path, folder,    at) {
  at = index(path, folder)
  if (at == 0 || (at > 1 && substr(path, at - 1, 1) != "/")) return ""
  return substr(path, at)
}

function rtl_path(path) {
  return project_path(path, "rtl/")
}

function waived(file, line,    index_) {
  for (index_ = 1; index_ <= waiver_count; index_++)
    if (waiver_file[index_] == file && line >= waiver_first[index_] && line <= waiver_last[index_]) {
      waiver_used[index_] = 1
      return 1
    }
  return 0
}

function percent(hit, total) {
  return total ? sprintf("%.1f", 100 * hit / total) : "100.0"
}

BEGIN {
  split(units, pairs, " ")
  for (index_ in pairs) {
    split(pairs[index_], pair, "=")
    unit_of[pair[1]] = pair[2]
  }
  while ((getline text < waivers) > 0) {
    if (text ~ /^[ \t]*(#|$)/) continue
    fields = split(text, word, " ")
    waiver_count++
    waiver_file[waiver_count] = word[1]
    range_count = split(word[2], range, "-")
    waiver_first[waiver_count] = range[1] + 0
    waiver_last[waiver_count] = range[range_count] + 0
    if (fields < 3 || word[2] !~ /^[0-9]+(-[0-9]+)?$/) bad_waivers = bad_waivers " " word[1] ":" word[2]
  }
  while ((getline text < top_results) > 0) {
    split(text, word, " ")
    if (word[1] == "PASS") passed[word[2]] = 1
    if (word[1] == "PASS") need_data("top_" word[2] "_" substr(word[3], 6) "_0.dat")
  }
  unit_count = split(unit_results, unit_file, " ")
  for (index_ = 1; index_ <= unit_count; index_++)
    while ((getline text < unit_file[index_]) > 0) {
      split(text, word, " ")
      if (word[1] == "PASS") need_data(word[2] "_" substr(word[3], 6) ".dat")
    }
  read_plan()
}

# every passed run must have left its points
function need_data(name,    path, text) {
  path = data "/" name
  if ((getline text < path) <= 0) missing_data = missing_data " " name
  close(path)
}

# a cover point of the test plan counts once one of the tests that it names has passed
function read_plan(    section, cell, name, tests, count, index_, test) {
  while ((getline text < plan) > 0) {
    if (text ~ /^Cover points/) section = 1
    else if (section && text ~ /^[A-Z][a-z]/) section = 0
    if (!section) continue
    if (text ~ /^   \* - /) {
      name = substr(text, 8)
      cell = 1
    } else if (cell && text ~ /^     - /) {
      cell = 0
      if (name == "Cover point") continue
      tests = substr(text, 8)
      gsub(/\([^)]*\)/, "", tests)
      sub(/ +$/, "", tests)
      count = split(tests, test, /[ ,]+/)
      plan_points++
      for (index_ = 1; index_ <= count; index_++)
        if (test[index_] in passed) {
          plan_points_hit++
          break
        }
      if (index_ > count) plan_missed = plan_missed "\ncover point without a passing test: " name " (" tests ")"
    }
  }
}

# points are keyed by file, line, column and kind, and count as hit when any instance hits them
/^C '/ {
  count = $NF + 0
  body = substr($0, 4, length($0) - length($NF) - 5)
  split(body, items, "\001")
  delete key
  for (index_ in items) {
    split(items[index_], entry, "\002")
    key[entry[1]] = entry[2]
  }
  file = rtl_path(key["f"])
  if (key["page"] ~ /^v_user/) {
    if (file == "") file = project_path(key["f"], "dv/checkers/")
    if (file == "") next
    name = file ":" key["l"] " " key["o"]
    user_total[name] = 1
    if (count > 0) user_hit[name] = 1
    next
  }
  if (file == "" || key["page"] !~ /^v_(line|branch)/) next
  files[file] = 1

  if (key["page"] ~ /^v_branch/ || key["o"] == "case" || key["o"] == "elsif") {
    point = file SUBSEP key["l"] SUBSEP key["n"] SUBSEP key["o"]
    if (waived(file, key["l"] + 0)) {
      branch_waived[point] = 1
      if (count > 0) waived_hit[file ":" key["l"]] = 1
    } else {
      branch_seen[point] = 1
      if (count > 0) branch_hit[point] = 1
    }
  }

  span_count = split(key["S"], spans, ",")
  for (span = 1; span <= span_count; span++) {
    bound_count = split(spans[span], bound, "-")
    for (line = bound[1] + 0; line <= bound[bound_count] + 0; line++) {
      if (waived(file, line)) {
        line_waived[file SUBSEP line] = 1
        if (count > 0) waived_hit[file ":" line] = 1
        continue
      }
      line_seen[file SUBSEP line] = 1
      if (count > 0) line_hit[file SUBSEP line] = 1
    }
  }
}

END {
  sorter = "sort -t: -k1,1 -k2,2n > " uncovered
  for (point in line_seen) {
    split(point, part, SUBSEP)
    file_lines[part[1]]++
    if (point in line_hit) file_lines_hit[part[1]]++
  }
  for (point in branch_seen) {
    split(point, part, SUBSEP)
    file_branches[part[1]]++
    if (point in branch_hit) file_branches_hit[part[1]]++
    else print part[1] ":" part[2] " branch " part[4] | sorter
  }
  for (point in line_seen)
    if (!(point in line_hit)) {
      split(point, part, SUBSEP)
      print part[1] ":" part[2] " line" | sorter
    }
  close(sorter)
  for (point in line_waived) waived_lines++
  for (point in branch_waived) waived_branches++

  printf "%-10s %-34s %18s %18s\n", "unit", "file", "lines", "branches"
  for (file in files) {
    unit = (file in unit_of) ? unit_of[file] : "other"
    printf "%-10s %-34s %8d/%-5d %5s%% %8d/%-5d %5s%%\n", unit, file, \
      file_lines_hit[file], file_lines[file], percent(file_lines_hit[file], file_lines[file]), \
      file_branches_hit[file], file_branches[file], percent(file_branches_hit[file], file_branches[file]) | "sort"
    unit_lines[unit] += file_lines[file]
    unit_lines_hit[unit] += file_lines_hit[file]
    unit_branches[unit] += file_branches[file]
    unit_branches_hit[unit] += file_branches_hit[file]
  }
  close("sort")

  printf "\n%-45s %18s %18s\n", "unit", "lines", "branches"
  order_count = split(unit_order " other", order, " ")
  for (index_ = 1; index_ <= order_count; index_++) {
    unit = order[index_]
    if (!(unit in unit_lines)) continue
    printf "%-45s %8d/%-5d %5s%% %8d/%-5d %5s%%\n", unit, unit_lines_hit[unit], unit_lines[unit], \
      percent(unit_lines_hit[unit], unit_lines[unit]), unit_branches_hit[unit], unit_branches[unit], \
      percent(unit_branches_hit[unit], unit_branches[unit])
    lines_total += unit_lines[unit]
    lines_hit += unit_lines_hit[unit]
    branches_total += unit_branches[unit]
    branches_hit += unit_branches_hit[unit]
  }
  line_rate = percent(lines_hit, lines_total)
  branch_rate = percent(branches_hit, branches_total)
  printf "%-45s %8d/%-5d %5s%% %8d/%-5d %5s%%\n", "total", lines_hit, lines_total, line_rate, \
    branches_hit, branches_total, branch_rate
  printf "waived: %d lines, %d branches\n", waived_lines, waived_branches

  for (index_ = 1; index_ <= waiver_count; index_++)
    if (!(index_ in waiver_used)) {
      printf "waiver matches no point: %s %d-%d\n", waiver_file[index_], waiver_first[index_], waiver_last[index_]
      stale_waivers++
    }
  for (name in waived_hit) printf "waived but hit: %s\n", name
  for (name in user_total) {
    user_points++
    if (name in user_hit) user_points_hit++
    else printf "cover property never hit: %s\n", name
  }
  if (user_points) printf "cover properties: %d of %d hit\n", user_points_hit, user_points
  printf "test plan cover points: %d of %d reached by a passing test%s\n", plan_points_hit, plan_points, plan_missed

  verdict = sprintf("lines %s%%, branches %s%%", line_rate, branch_rate)
  reason = ""
  if (steps != 0) reason = reason ", a build or test step failed"
  if (missing_data != "") reason = reason ", no coverage data from" missing_data
  if (lines_total == 0) reason = reason ", no rtl coverage data"
  if (line_rate + 0 < line_goal) reason = reason ", lines under " line_goal "%"
  if (branch_rate + 0 < branch_goal) reason = reason ", branches under " branch_goal "%"
  if (bad_waivers != "") reason = reason ", waiver without a line or reason:" bad_waivers
  if (stale_waivers) reason = reason ", waiver matches no point"
  if (user_points == 0) reason = reason ", no cover property data"
  if (user_points_hit < user_points) reason = reason ", cover property never hit"
  if (plan_points == 0 || plan_points_hit < plan_points) reason = reason ", test plan cover point not reached"
  print (reason == "" ? "PASS" : "FAIL") " coverage: " verdict reason > result
  exit reason != ""
}
endef

.PHONY: coverage coverage-top coverage-unit coverage-report

# The top-level build and tests take the longest, so they keep their own job counts and the unit builds and
# seeds run beside them at a lower priority.
coverage:
	@mkdir -p $(RESULTS)
	@rm -f $(COV_RESULT)
	@rm -rf $(COV_DATA) $(COV_BUILD)/results
	@mkdir -p $(COV_DATA) $(COV_BUILD)/results
	@start=$$(date +%s); \
	  $(COV_MAKE) -k -j $(JOBS) coverage-top coverage-unit; status=$$?; \
	  $(COV_MAKE) coverage-report COV_STEP_STATUS=$$status; report=$$?; \
	  echo "coverage run time: $$(( $$(date +%s) - start )) s"; \
	  [ -s $(COV_RESULT) ] || echo "FAIL coverage: no report, see $(COV_BUILD)" > $(COV_RESULT); \
	  cat $(COV_RESULT); [ $$status -eq 0 ] && [ $$report -eq 0 ]

# top-level harness, same sources and options as the regression build
$(COV_BUILD)/gdv_coverage_dump.sv: dv/coverage.mk
	@mkdir -p $(@D)
	$(file >$@,$(COV_DUMP_SV))

$(COV_BUILD)/testbench.vlt: dv/coverage.mk
	@mkdir -p $(@D)
	$(file >$@,$(COV_TESTBENCH_VLT))

$(COV_TOP_OBJ)/Vgdv_tb_top.mk: $(TOP_RTL) $(COV_BUILD)/gdv_coverage_dump.sv $(COV_BUILD)/testbench.vlt $(TB_SOURCES) \
  $(MODEL_SOURCES)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(COV_FLAGS) $(COV_BUILD)/gdv_coverage_dump.sv -Mdir $(COV_TOP_OBJ) -o Vgdv_tb_top \
	  $(abspath $(TB_SOURCES) $(MODEL_SOURCES)) > $(COV_BUILD)/top_build.log 2>&1

$(COV_TOP_OBJ)/Vgdv_tb_top: $(COV_TOP_OBJ)/Vgdv_tb_top.mk $(TB_SOURCES) $(MODEL_SOURCES) $(TB_HEADERS)
	$(MAKE) -C $(COV_TOP_OBJ) -f Vgdv_tb_top.mk -j $(TOP_JOBS) OPT_FAST=-O1 OPT_SLOW=-O0 Vgdv_tb_top \
	  >> $(COV_BUILD)/top_build.log 2>&1

coverage-top: $(COV_TOP_OBJ)/Vgdv_tb_top
	@mkdir -p $(COV_DATA) $(COV_BUILD)/results
	python3 dv/tb/run_tests.py --binary $(COV_TOP_OBJ)/Vgdv_tb_top --cases dv/tests/cases/regression.list \
	  --known dv/tests/known_issues.txt --jobs $(TOP_JOBS) --timeout 600 --log-dir $(COV_BUILD)/logs \
	  --results $(COV_BUILD)/results/top.txt > $(COV_BUILD)/top_run.log 2>&1 \
	  || { tail -n 1 $(COV_BUILD)/top_run.log; exit 1; }
	@tail -n 1 $(COV_BUILD)/top_run.log

# unit testbenches, same seeds and pass rule as the unit-test rule, the seeds of a unit run at once
coverage-unit: $(addprefix $(COV_BUILD)/results/unit_,$(addsuffix .txt,$(UNIT_TESTS)))
	@! grep -h '^FAIL' $^

# The seeds take seconds, so the unit models are compiled without optimization, which takes a quarter of the time.
$(COV_BUILD)/results/unit_%.txt: $(COV_BUILD)/testbench.vlt
	@mkdir -p $(@D) $(COV_DATA) $(COV_BUILD)/unit/$*
	@rm -f $(COV_BUILD)/unit/$*/tb $(COV_BUILD)/unit/$*/seed*.result
	@$(COV_NICE) $(VERILATOR) --cc --exe --main --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	  $(COV_FLAGS) -F $(RTL_LIST) -F $(CHECKER_LIST) -F dv/unit/$*/files.f --top-module tb_gdv_$* \
	  -Mdir $(COV_BUILD)/unit/$* -o tb > $(COV_BUILD)/unit/$*/build.log 2>&1 \
	  && $(COV_NICE) $(MAKE) -C $(COV_BUILD)/unit/$* -f Vtb_gdv_$*.mk OPT_FAST=-O0 OPT_SLOW=-O0 tb \
	  >> $(COV_BUILD)/unit/$*/build.log 2>&1 \
	  || { echo "FAIL unit_$* build: see $(COV_BUILD)/unit/$*/build.log" > $@; exit 0; }
	@for seed in $(UNIT_SEEDS); do \
	  { if timeout 600 $(COV_NICE) $(COV_BUILD)/unit/$*/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	      +verilator+coverage+file+$(COV_DATA)/unit_$*_$$seed.dat > $(COV_BUILD)/unit/$*/seed$$seed.log 2>&1 \
	      && grep '^TEST' $(COV_BUILD)/unit/$*/seed$$seed.log | tail -n 1 | grep -q '^TEST PASSED'; \
	    then echo "PASS unit_$* seed=$$seed"; \
	    else echo "FAIL unit_$* seed=$$seed: $$(grep -E '^TEST|Error|Assert' $(COV_BUILD)/unit/$*/seed$$seed.log | tail -n 1)"; \
	    fi > $(COV_BUILD)/unit/$*/seed$$seed.result; } & \
	done; wait
	@for seed in $(UNIT_SEEDS); do cat $(COV_BUILD)/unit/$*/seed$$seed.result 2>/dev/null \
	  || echo "FAIL unit_$* seed=$$seed: no result"; done > $@
	@cat $@

# merge, annotate, summarize rtl/ only
$(COV_BUILD)/summary.awk: dv/coverage.mk
	@mkdir -p $(@D)
	$(file >$@,$(value COV_SUMMARY_AWK))

coverage-report: $(COV_BUILD)/summary.awk
	@verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_DATA)/*.dat
	@rm -rf $(COV_BUILD)/annotated
	@verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat \
	  > $(COV_BUILD)/annotate.log 2>&1
	@awk -f $(COV_BUILD)/summary.awk -v waivers=$(COV_WAIVERS) -v units="$(COV_UNIT_MAP)" \
	  -v unit_order="$(COV_UNITS) top ram_map" -v plan=doc/test_plan.rst -v top_results=$(COV_BUILD)/results/top.txt \
	  -v line_goal=$(COV_LINE_GOAL) -v branch_goal=$(COV_BRANCH_GOAL) -v steps=$(COV_STEP_STATUS) \
	  -v data=$(COV_DATA) -v unit_results="$(wildcard $(COV_BUILD)/results/unit_*.txt)" \
	  -v result=$(COV_RESULT) -v uncovered=$(COV_BUILD)/uncovered.txt \
	  $(COV_BUILD)/merged.dat > $(COV_BUILD)/summary.txt; status=$$?; \
	  cat $(COV_BUILD)/summary.txt; exit $$status
