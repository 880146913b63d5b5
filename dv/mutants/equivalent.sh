#!/usr/bin/env bash
# Proves one mutant equivalent: dv/mutants/equivalent.sh <id>.
# An .eqy configuration compares gold.v and gate.v with eqy. An .sby configuration is either a miter
# of the two sides, where they keep state in different shapes, or a k-induction proof on one of them,
# for a mutant that only reachability hides. gold_module.v and gate_module.v hold the two sides with
# gold_ and gate_ before the module name, for a miter that instantiates both and reads their registers.
# shell.v holds the mutated module's ports with no body, for a proof of the logic around it that takes
# the module's outputs as free values. macro_shells.v holds every RAM macro of rtl/macros as a black
# box with the macro's own ports.
set -u
id=$1
table=dv/mutants/mutants.tsv
row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || { echo "FAIL $id is not in $table"; exit 1; }
IFS=$'\t' read -r _ file line _ _ old new _ _ <<<"$row"
configs=dv/mutants/eqy/$id
compgen -G "$configs/*.[es][qb]y" >/dev/null || { echo "FAIL no eqy or sby configuration in $configs"; exit 1; }

dir=build/mutants/eqy_$id
rm -rf "$dir"
mkdir -p "$dir"
cp rtl/crs_defs.vh rtl/*.v rtl/macros/ICGx1_ASAP7_75t_R.v "$configs"/* "$dir/"
cp "$file" "$dir/gold.v"
if ! dv/mutants/apply.sh "$file" "$line" "$old" "$new" >"$dir/gate.v"; then
  echo "FAIL line gone from $file"
  exit 1
fi

sed -E 's/^module ([A-Za-z0-9_]+)/module gold_\1/' "$dir/gold.v" >"$dir/gold_module.v"
sed -E 's/^module ([A-Za-z0-9_]+)/module gate_\1/' "$dir/gate.v" >"$dir/gate_module.v"
{ grep '^`include' "$dir/gold.v"; sed -n '/^module /,/^);/p' "$dir/gold.v"; echo endmodule; } >"$dir/shell.v"
for macro in rtl/macros/fakeram7_*.v; do
  echo '(* blackbox *)'
  sed -n '/^module /,/^);/p' "$macro" | sed -E 's/output reg  /output wire /'
  echo endmodule
done >"$dir/macro_shells.v"

failed=0
for config in "$dir"/*.eqy "$dir"/*.sby; do
  [ -f "$config" ] || continue
  name=$(basename "$config")
  tool=eqy
  [[ "$name" == *.sby ]] && tool=sby
  if (cd "$dir" && timeout 1500 "$tool" -f "$name" >"$name.log" 2>&1) && grep -q 'DONE (PASS' "$dir/$name.log"; then
    echo "PASS $id $name"
  else
    echo "FAIL $id $name, see $dir/$name.log"
    failed=1
  fi
done
exit $failed
