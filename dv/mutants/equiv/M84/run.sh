#!/bin/bash
# M84 equivalence proof
set -u
here=$(cd "$(dirname "$0")" && pwd)

# Allow 80 minutes, because the single sequential partition takes about 35 on an idle core
exec python3 "$here/../run_equiv.py" M84 --timeout 4800 "$@"
