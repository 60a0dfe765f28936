# Fills an eqcheck job template and runs it, for equiv.sh and equiv_netlists.sh
# usage (sourced): run_eqcheck TEMPLATE WORK_DIR DESIGN_NAME
# Needs LIB_FILES from the flow's vars.sh. Exits with eqcheck's own status.
run_eqcheck() {
  local template=$1 work=$2 top=$3 libs status=0 start
  libs=$(printf "'%s', " $LIB_FILES)
  sed -e "s|@TOP@|$top|g" -e "s|@LIBS@|${libs%, }|" -e "s|@WALL@|${EQUIV_WALL_S:-3600}|" \
    "$template" > "$work/job.yaml"
  [ -n "${EQUIV_THREADS:-}" ] && echo "threads: $EQUIV_THREADS" >> "$work/job.yaml"

  cd "$work"
  start=$(date +%s)
  eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
  echo "eqcheck $top: exit $status after $(( $(date +%s) - start )) s"
  tail -5 eqcheck.log
  exit $status
}
