#!/bin/bash
# M104 equivalence proof
set -u
here=$(cd "$(dirname "$0")" && pwd)
exec python3 "$here/../run_equiv.py" M104 "$@"
