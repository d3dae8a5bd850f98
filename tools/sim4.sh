#!/usr/bin/env bash
# Run top-level tests of dv/tests/tests.txt in poppy: sim4.sh <build dir> <test>...
set -uo pipefail
build=$1
shift
passed=0
failed=0
known=0
for name in "$@"; do
  line=$(grep -E "^${name}[[:space:]]" dv/tests/tests.txt | head -n 1)
  if [ -z "$line" ]; then
    echo "sim4: $name is not in dv/tests/tests.txt"
    failed=$((failed + 1))
    continue
  fi
  read -r _ variant stem rest <<< "$line"
  options=()
  plusargs=()
  # Map the two-state random start of the other simulator onto poppy's own
  for argument in $rest; do
    case "$argument" in
      +verilator+rand+reset+2) options+=(--two-state=random:7 --two-state-module "kd_rx_${variant}") ;;
      +verilator+*) ;;
      *) plusargs+=("$argument") ;;
    esac
  done
  if [ "$variant" = sta ]; then
    options+=(-D KD_BUILD_STA)
  fi
  out="$build/$name"
  mkdir -p "$out"
  echo "sim4: $name ($variant build)"
  if poppy sim -f "rtl/kd_rx_${variant}.f" -f rtl/kd_check.f -f dv/tb/tb.f --top tb_top --seed 1 \
      "${options[@]}" "+test=$name" "+case=dv/tests/cases/$stem" +tables=dv/tables/kd_tables.txt \
      "+out=$out" "${plusargs[@]}" > "$out/run.log" 2>&1; then
    echo "sim4: $name: PASS"
    passed=$((passed + 1))
  elif grep -q "^   \* - \`\`sim4/${name}\`\`" doc/known_issues.rst; then
    echo "sim4: $name: FAIL (known issue), see $out/run.log"
    known=$((known + 1))
  else
    echo "sim4: $name: FAIL, see $out/run.log"
    failed=$((failed + 1))
  fi
done
if [ "$known" -gt 0 ]; then
  echo "sim4: $known failing as listed in doc/known_issues.rst"
fi
echo "sim4: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
