#!/bin/sh
# Writes every named case into one file, behind a gha_tb_test that runs the one named by +test
# usage: cases.sh CASE_DIR TEST...
set -e
case_dir=$1
shift

for test in "$@"; do
	sed "s/^module gha_tb_test\b/module gha_tb_case_$test/" "$case_dir/$test.sv"
done

echo "module gha_tb_test;"
for test in "$@"; do
	echo "  gha_tb_case_$test u_$test ();"
done

# Each case runs from a process of its own. Verilator inlines a case's tasks into the process
# that calls them, and one process calling every case gives a single C++ function too large to
# compile in reasonable time.
cat <<'EOF'
  string name;
  bit started;
  bit finished;

  task automatic run();
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no +test given");
    case (name)
EOF
for test in "$@"; do
	echo "      \"$test\": ;"
done
cat <<'EOF'
      default: $fatal(1, "unknown test %s", name);
    endcase
    started = 1;
    wait (finished);
  endtask
EOF
for test in "$@"; do
	echo "  initial begin wait (started); if (name == \"$test\") begin u_$test.run(); finished = 1; end end"
done
echo "endmodule"
