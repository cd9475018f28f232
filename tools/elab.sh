#!/usr/bin/env bash
# Elaborate one build and refuse latches, loops, undriven and multiply driven nets: elab.sh TOP FILELIST
set -euo pipefail
exec gatesyn lint --top "$1" --rules chip --no-latches -f "$2"
