#!/bin/bash
# M83 masking proof
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=build/eqy
while [ $# -gt 0 ]; do
  case $1 in
    --build) build=$2; shift 2 ;;
    *) shift ;;
  esac
done

# Prove the unit's own masking of the flag, then accept only sby's final pass over a model that holds assertions
mkdir -p "$build"
build=$(cd "$build" && pwd)
log="$build/M83-sby.log"
echo "equiv: M83 masking proof in $build/M83"
(cd "$here" && sby -f -d "$build/M83" M83.sby) > "$log" 2>&1
rc=$?
grep -E "Assert failed|summary: engine|DONE \(" "$log"
python3 "$here/../../../formal/check_properties.py" "$build/M83"
properties=$?
if [ "$rc" -eq 0 ] && [ "$properties" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$log"; then
  echo "equiv: M83 PROVED"
  exit 0
fi
echo "equiv: M83 NOT PROVED, see $log"
exit 1
