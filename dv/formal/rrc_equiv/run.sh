#!/usr/bin/env bash
# Proves vy_rrc equal to the vy_rrc of an earlier revision: run.sh [REV], REV c6769a0 by default
set -euo pipefail

rev=${1:-c6769a0}
here=$(cd "$(dirname "$0")" && pwd)
root=$(git -C "$here" rev-parse --show-toplevel)
work=$(mktemp -d "${TMPDIR:-/tmp}/vy_rrc_equiv.XXXXXX")

for tool in git yosys sby yosys-smtbmc bitwuzla python3; do
  command -v "$tool" > /dev/null || { echo "ERROR missing tool: $tool"; exit 1; }
done

# Old package and unit under new names, so that both copies elaborate side by side
mkdir -p "$work/old" "$work/new"
old_files=$(git -C "$root" ls-tree --name-only "$rev" rtl/rrc/ | grep '\.sv$')
for path in rtl/pkg/vy_pkg.sv $old_files; do
  git -C "$root" show "$rev:$path" |
    sed -E 's/\bvy_pkg\b/vy_pkg_old/g; s/\bvy_rrc/vy_rrc_old/g' > "$work/old/$(basename "$path")"
done
cp "$root/rtl/pkg/vy_pkg.sv" "$root"/rtl/rrc/*.sv "$work/new/"
cp "$root/rtl/common/vy_assert.svh" "$here/vy_rrc_equiv.sv" "$work/"

files=""
for dir in new old; do
  files="$files $dir/vy_pkg.sv $(cd "$work" && ls $dir/*.sv | grep -v '/vy_pkg\.sv$' | tr '\n' ' ')"
done

# Flat miter, then both copies on one set of registers
(cd "$work" && yosys -q -l miter.log -p "read_slang -I . $files vy_rrc_equiv.sv --top vy_rrc_equiv; \
  hierarchy -top vy_rrc_equiv; proc; setattr -unset keep_hierarchy; \
  setattr -mod -unset keep_hierarchy; flatten; opt_clean; write_json miter.json") || {
  echo "FAIL the miter does not elaborate (kept $work)"; exit 1; }
python3 "$here/share_state.py" "$work/miter.json" "$work/shared.json" || {
  echo "FAIL no register of $rev matches one of the current vy_rrc (kept $work)"; exit 1; }

cat > "$work/equiv.sby" <<SBY
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_json shared.json
prep -top vy_rrc_equiv

[files]
$work/shared.json
SBY

status=0
(cd "$work" && sby -f equiv.sby > sby.log 2>&1) || status=$?
if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$work/sby.log"; then
  echo "PASS vy_rrc equal to $rev"
  rm -rf "$work"
  exit 0
fi
grep -E "Assert failed|failed assertion|summary|DONE|ERROR" "$work/sby.log" | tail -20
echo "FAIL vy_rrc differs from $rev, or the proof did not finish (kept $work)"
exit 1
