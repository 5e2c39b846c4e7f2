#!/usr/bin/env bash
# Cycle-count targets across the checking modes

exec python3 "$(dirname "$0")/run_programs.py" "$@"
