#!/usr/bin/env bash
# Fail early when a project tool is missing
set -u
status=0
for tool in gatesyn poppy; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
