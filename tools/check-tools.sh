#!/usr/bin/env bash
# the team's tools are installed on the build machines, not fetched; a missing one fails the run
status=0
for tool in poppy gatesyn; do
  if ! command -v "$tool" >/dev/null; then
    echo "missing tool: $tool"
    status=1
  fi
done
exit $status
