# Line and branch coverage of rtl/*.sv, merged from the data that every
# top-level test run writes. Include after the top-level test makefiles.

COV_DIR ?= $(BUILD)/coverage
COV_MIN ?= 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_KNOWN := dv/known_failures.txt
COV_UNHIT := dv/cover/known_unhit.txt

# The runs of every top-level test, and the data files they write
COV_RUNS := $(addprefix dv-run-,$(DV_TESTS)) $(addprefix dv4-run-,$(DV4_TESTS)) \
            $(addprefix ds-run-,$(DS_TESTS)) ds-core-runs
COV_DATA := $(patsubst %,$(DV_BUILD)/%.dat,$(DV_TESTS)) $(patsubst %,$(DV4_BUILD)/%.dat,$(DV4_TESTS)) \
            $(patsubst %,$(DS_BUILD)/%.dat,$(DS_TESTS) $(DSC_TESTS))

# Points of v_line pages count as lines, v_branch as branches, each summed
# over instances. A waiver names a file, a fragment of exactly one of its
# lines and a reason, and any waiver that does not match that way is an error.
# A fragment that starts with a space must match from the start of the line,
# indentation included. A waiver on the first line of a function also covers
# its body up to endfunction, for functions that only run at elaboration.
define COV_SUMMARY
function fail(message) { print "coverage: " message; failed = 1; exit 1 }

BEGIN {
  while ((status = getline entry < waivers) > 0) {
    if (entry ~ /^[ \t]*(#|$)/) continue
    fields = split(entry, part, / \| /)
    if (fields != 3 || part[1] == "" || part[2] == "" || part[3] == "") fail("bad waiver: " entry)
    waiver_count++
    waiver_file[waiver_count] = part[1]
    waiver_text[waiver_count] = part[2]
    hits = 0
    line_number = 0
    in_function = 0
    while ((status = getline source < part[1]) > 0) {
      line_number++
      position = index(source, part[2])
      if (part[2] ~ /^[ \t]/ ? position == 1 : position > 0) {
        hits++
        waived[part[1] ":" line_number] = 1
        if (source ~ /^[ \t]*function[ \t]/) in_function = 1
      } else if (in_function) {
        waived[part[1] ":" line_number] = 1
        if (source ~ /^[ \t]*endfunction/) in_function = 0
      }
    }
    if (in_function) fail("no endfunction after waiver: " entry)
    if (status < 0) fail("cannot read " part[1])
    close(part[1])
    if (hits != 1) fail("waiver matches " hits " lines: " entry)
  }
  if (status < 0) fail("cannot read " waivers)
}

/^C '/ {
  body = $0
  sub(/^C '/, "", body)
  count = body
  sub(/.*' /, "", count)
  sub(/' [0-9]+$/, "", body)
  if (count !~ /^[0-9]+$/) fail("cannot parse: " $0)
  file = ""; line = ""; page = ""; column = ""; comment = ""
  keys = split(body, pair, "\001")
  for (k = 1; k <= keys; k++) {
    split(pair[k], kv, "\002")
    if (kv[1] == "f") file = kv[2]
    else if (kv[1] == "l") line = kv[2]
    else if (kv[1] == "n") column = kv[2]
    else if (kv[1] == "page") page = kv[2]
    else if (kv[1] == "o") comment = kv[2]
  }
  if (file == "" || line == "" || page == "") fail("cannot parse: " $0)
  sub(/^.*\/rtl\//, "rtl/", file)
  if (file !~ /^rtl\/[^\/]+\.sv$/) next
  if (page ~ /^v_line/) kind = "line"
  else if (page ~ /^v_branch/) kind = "branch"
  else next
  point = file SUBSEP line SUBSEP column SUBSEP comment SUBSEP kind
  if (!(point in hit)) { hit[point] = 0; points++ }
  hit[point] += count
  next
}

/^#/ || /^$/ { next }
{ fail("cannot parse: " $0) }

END {
  if (failed) exit 1
  if (points == 0) fail("no RTL coverage points in the data")
  for (point in hit) {
    split(point, field, SUBSEP)
    file = field[1]; kind = field[5]
    files[file] = 1
    if ((file ":" field[2]) in waived) { excluded[kind]++; continue }
    total[file, kind]++; total_all[kind]++
    if (hit[point] > 0) { covered[file, kind]++; covered_all[kind]++ }
    else printf "%s:%s %s %s\n", file, field[2], kind, field[4] > uncovered
  }
  close(uncovered)

  names = 0
  for (file in files) {
    names++
    for (k = names; k > 1 && name[k - 1] > file; k--) name[k] = name[k - 1]
    name[k] = file
  }

  printf "%-30s %18s %18s\n", "file", "lines", "branches"
  for (k = 1; k <= names; k++) {
    file = name[k]
    printf "%-30s %18s %18s\n", file, ratio(covered[file, "line"], total[file, "line"]),
      ratio(covered[file, "branch"], total[file, "branch"])
  }
  printf "%-30s %18s %18s\n", "total", ratio(covered_all["line"], total_all["line"]),
    ratio(covered_all["branch"], total_all["branch"])
  printf "waived points: %d lines, %d branches\n", excluded["line"], excluded["branch"]

  if (total_all["line"] == 0 || total_all["branch"] == 0) fail("no line or no branch points")
  if (100 * covered_all["line"] < min * total_all["line"]) short = 1
  if (100 * covered_all["branch"] < min * total_all["branch"]) short = 1
  if (short) { print "coverage: below " min "%"; exit 1 }
}

function ratio(hits, count) {
  if (count == 0) return "-"
  return sprintf("%d/%d %5.1f%%", hits, count, 100 * hits / count)
}
endef

# Merge, annotate and summarize. A listed known failure leaves no data and
# is named, and any other test without data fails the report.
.PHONY: coverage
coverage: export COV_PROGRAM := $(value COV_SUMMARY)
coverage: $(COV_RUNS)
	@mkdir -p $(COV_DIR)
	@missing=0; : > $(COV_DIR)/data.txt; \
	for data in $(COV_DATA); do \
	  test=$$(basename $$data .dat); \
	  if ! test -s $$data; then \
	    if grep -q "^$$test " $(COV_KNOWN) 2>/dev/null; then \
	      echo "not counted: $$test, a known failure"; \
	    else echo "missing coverage data: $$test"; missing=1; fi; \
	  elif ! head -1 $$data | grep -q '^# SystemC::Coverage-3$$' || \
	    grep -qv -e '^#' -e "^C '.*' [0-9][0-9]*$$" $$data; then \
	    echo "cannot parse coverage data: $$data"; missing=1; \
	  else echo $$data >> $(COV_DIR)/data.txt; fi; \
	done; test $$missing -eq 0
	@rm -rf $(COV_DIR)/annotated
	verilator_coverage --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/data.txt)
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat > /dev/null
	@echo "coverage over $$(wc -l < $(COV_DIR)/data.txt) of $(words $(COV_DATA)) top-level tests"
	@awk -v min=$(COV_MIN) -v waivers=$(COV_WAIVERS) -v uncovered=$(COV_DIR)/uncovered.txt \
	  "$$COV_PROGRAM" $(COV_DIR)/merged.dat; status=$$?; \
	sort -t: -k1,1 -k2,2n -o $(COV_DIR)/uncovered.txt $(COV_DIR)/uncovered.txt 2>/dev/null; \
	echo "annotated sources in $(COV_DIR)/annotated, points never reached in $(COV_DIR)/uncovered.txt"; \
	python3 dv/cover/cover_points.py --sources $(DV_COVER_SRC) --known $(COV_UNHIT) \
	  --report $(COV_DIR)/cover_points.txt $$(cat $(COV_DIR)/data.txt) || status=1; \
	exit $$status
