# Shared by synth.sh and pnr.sh: environment for the OpenROAD flow and the timing run.

# flow_env <config> <design> <out dir>
flow_env() {
  [ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "FLOW_HOME not set"; exit 1; }
  local cfg=$1 design=$2 files
  FLOW_OUT=$3
  mkdir -p "$FLOW_OUT"
  # expand the file list (nested -f), synthesizable files only
  expand() { while read -r line; do
    case "$line" in ""|"#"*) ;; "-f "*) expand < "${line#-f }";; *) echo "$root/$line";; esac
  done; }
  files=$(expand < "rtl/km_$cfg.f" | tr '\n' ' ')
  export KM_CFG=$cfg KM_UNIT=$design KM_FILES="$files" KM_ROOT=$root TMPDIR=/tmp
  local nick; nick=$(flow_var DESIGN_NICKNAME)
  FLOW_RESULTS=$FLOW_OUT/results/asap7/$nick/base
  FLOW_REPORTS=$FLOW_OUT/reports/asap7/$nick/base
  FLOW_LOGS=$FLOW_OUT/logs/asap7/$nick/base
}

flow() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$FLOW_OUT" \
    NUM_CORES="${KM_CORES:-4}" "$@"
}

flow_var() { flow -s "print-$1" | sed "s/^$1: *//"; }

# flow_sta <odb> <spef or empty> <out dir>: timing.txt (full) and report.txt (summary), printed;
# fails unless the timing run passes and its report ends in a passed sign-off line
flow_sta() {
  local status=0
  rm -f "$3/report.txt"
  KM_WC_LIBS=$(flow_var WC_LIB_FILES) KM_BC_LIBS=$(flow_var BC_LIB_FILES) KM_ODB=$1 KM_SPEF=$2 \
    KM_SDC="$root/syn/constraints.sdc" KM_REPORT="$3/report.txt" KM_DESIGN="$KM_UNIT ($KM_CFG)" \
    openroad -exit -no_init "$root/syn/sta.tcl" > "$3/timing.txt" 2>&1 || status=$?
  [ -f "$3/report.txt" ] && cat "$3/time.txt" >> "$3/report.txt" && cat "$3/report.txt"
  if [ "$status" -ne 0 ] || ! grep -qx "sign-off: pass" "$3/report.txt" 2>/dev/null; then
    echo "$KM_UNIT ($KM_CFG): sign-off failed (timing run exit $status), see $3/report.txt and $3/timing.txt"
    return 1
  fi
}
