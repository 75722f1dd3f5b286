#!/usr/bin/env bash
# Turn a test list into run lines, longest expected run first in the final sort
#   test_list.sh <test-dir> <top-module> <build-dir> [test-name]
# STG_TEST_LIST names the list (tests.txt, the CI list, by default). A test named on the command
# line is looked up in tests.txt and tests_extra.txt, the list of runs outside CI.
# A list line is [known:]<name> [<seconds>s] <plusargs>. The seconds give the expected run
# time (30 when absent), and known: marks a known failure. Each run line is
#   <seconds> TAB <binary> TAB <log> TAB <test|known> TAB <name and plusargs>
set -u
dir=$1
top=$2
build=$3
filter=${4:-}

lists=("$dir/${STG_TEST_LIST:-tests.txt}")
[ -n "$filter" ] && lists=("$dir/tests.txt" "$dir/tests_extra.txt")
for list in "${lists[@]}"; do
  [ -f "$list" ] && grep -v '^\s*\(#.*\)\?$' "$list"
done | while read -r name rest; do
  mark=test
  if [ "${name#known:}" != "$name" ]; then
    mark=known
    name=${name#known:}
  fi
  seconds=30
  first=${rest%% *}
  if [[ $first =~ ^[0-9]+s$ ]]; then
    seconds=${first%s}
    rest=${rest#"$first"}
    rest=${rest# }
  fi
  if [ -z "$filter" ] || [ "$name" = "$filter" ]; then
    printf '%s\t%s\t%s\t%s\t%s\n' "$seconds" "$build/obj/$top" "$build/$name.log" "$mark" "$name $rest"
  fi
done
