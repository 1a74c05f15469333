#!/usr/bin/env bash
# Builds and checks the update ordering models and the flow table's commit
# model, each with its weakened variants.
# Usage: run_models.sh MODEL_DIR OUT_DIR THREADS [JOBS]
set -u

src=$1
out=$2
threads=$3
jobs=${4:-1}
limit=300
mkdir -p "$out"

# Scenario range of the message model, as a sed expression
only() {
  echo "s/FirstScenario: [0-9]*/FirstScenario: $1/;s/LastScenario: [0-9]*/LastScenario: $1/"
}

# Tenant order of the two-tenant pipeline scripts
pattern() {
  echo "s/FirstPattern: [0-9]*/FirstPattern: $1/;s/LastPattern: [0-9]*/LastPattern: $1/"
}

# Tenant order and second bucket of a tenant, as one part of a run
part() {
  echo "$(pattern $1);s/FirstSecondBucket: [0-9]*/FirstSecondBucket: $2/;s/LastSecondBucket: [0-9]*/LastSecondBucket: $2/"
}
apart="s/NestedRoutes: true/NestedRoutes: false/"

# A wait of the two-tenant model that covers the other tenant, not its own
other() {
  echo "s/$1WaitsOwn: true/$1WaitsOwn: false/;s/$1WaitsOther: false/$1WaitsOther: true/"
}

# Each run is NAME:MODEL:EXPECT[:SED], EXPECT pass or fail. A variant
# removes one wait through its constants and must be caught. The message
# model's symmetric compare adds waits that the rule does not need and must
# still pass, as must the pipelined fence with its fence. The pipeline model
# with routes that nest with none of the key has three commands, and the
# two-tenant pipeline model runs in parts by tenant order, second bucket and
# whether the two routes of a tenant nest, to stay within the time limit.
# The two-tenant variants either share a filter word or spare between the
# tenants, or make a per-tenant wait cover the other tenant instead of its
# own.
runs=(
  "messages:update_messages.m:pass"
  "messages_symmetric_compare:update_messages.m:pass:s/CoveredWait: false/CoveredWait: true/;s/NestAddWait: false/NestAddWait: true/"
  "messages_pipelined_fence:update_messages.m:pass:s/PipelinedFence: false/PipelinedFence: true/"
  "pipeline:update_pipeline.m:pass"
  "pipeline_other_routes:update_pipeline.m:pass:s/NumCmds: 4/NumCmds: 3/;s/AllKeyed: true/AllKeyed: false/"
  "tenants_replacement:update_tenants.m:pass:$(only 1)"
  "tenants_spare:update_tenants.m:pass:$(only 2)"
  "tenants_one_word:update_tenants.m:pass:$(only 3)"
  "tenants_delete_pair:update_tenants.m:pass:$(only 4)"
  "tenants_short_replacement:update_tenants.m:pass:$(only 5)"
  "tenants_other_route:update_tenants.m:pass:$(only 6)"
  "tenants_pipeline_aab_one_bucket:update_tenants_pipeline.m:pass:$(part 0 0)"
  "tenants_pipeline_aab_nested:update_tenants_pipeline.m:pass:$(part 0 1)"
  "tenants_pipeline_aab_apart:update_tenants_pipeline.m:pass:$(part 0 1);$apart"
  "tenants_pipeline_aba_one_bucket:update_tenants_pipeline.m:pass:$(part 1 0)"
  "tenants_pipeline_aba_nested:update_tenants_pipeline.m:pass:$(part 1 1)"
  "tenants_pipeline_aba_apart:update_tenants_pipeline.m:pass:$(part 1 1);$apart"
  "tenants_pipeline_abb_one_bucket:update_tenants_pipeline.m:pass:$(part 2 0)"
  "tenants_pipeline_abb_nested:update_tenants_pipeline.m:pass:$(part 2 1)"
  "tenants_pipeline_abb_apart:update_tenants_pipeline.m:pass:$(part 2 1);$apart"
  "messages_no_bucket_lock:update_messages.m:fail:$(only 3);s/BucketLock: true/BucketLock: false/"
  "messages_no_fence:update_messages.m:fail:$(only 1);s/DeleteFence: true/DeleteFence: false/"
  "messages_turn_no_longer_add:update_messages.m:fail:$(only 1);s/TurnWaitsCovered: true/TurnWaitsCovered: false/"
  "messages_turn_no_shorter_add:update_messages.m:fail:$(only 10);s/TurnWaitsCovering: true/TurnWaitsCovering: false/"
  "messages_turn_no_filter_write:update_messages.m:fail:$(only 13);s/TurnWaitsFilter: true/TurnWaitsFilter: false/"
  "messages_turn_live_adds:update_messages.m:fail:$(only 8);s/TurnLiveOnly: false/TurnLiveOnly: true/"
  "messages_no_cover_wait:update_messages.m:fail:$(only 9);s/CoverWait: true/CoverWait: false/"
  "messages_no_spare_wait:update_messages.m:fail:$(only 5);s/SpareWait: true/SpareWait: false/"
  "messages_no_spare_refusal:update_messages.m:fail:$(only 14);s/SpareRefusal: true/SpareRefusal: false/"
  "messages_spare_write_failures_only:update_messages.m:fail:$(only 15);s/RefuseAnyFailure: true/RefuseAnyFailure: false/"
  "messages_spare_sample_at_handshake:update_messages.m:fail:$(only 17);s/SampleAtPresent: true/SampleAtPresent: false/"
  "messages_spare_rest_zero:update_messages.m:fail:$(only 5);s/SpareRest: Dead/SpareRest: Zero/;s/FreeNeedsDead: true/FreeNeedsDead: false/"
  "messages_free_any_length:update_messages.m:fail:$(only 7);s/FreeNeedsDead: true/FreeNeedsDead: false/"
  "messages_table_zero:update_messages.m:fail:$(only 6);s/TableFill: Dead/TableFill: Zero/;s/FreeNeedsDead: true/FreeNeedsDead: false/"
  "messages_pipelined_no_fence:update_messages.m:fail:$(only 8);s/PipelinedFence: false/PipelinedFence: true/;s/DeleteFence: true/DeleteFence: false/"
  "pipeline_queue_at_free:update_pipeline.m:fail:s/QueueAtStart: true/QueueAtStart: false/"
  "pipeline_no_lock_bypass:update_pipeline.m:fail:s/LockBypass: true/LockBypass: false/"
  "pipeline_fence_drops_decision:update_pipeline.m:fail:s/FenceMergesDecision: true/FenceMergesDecision: false/"
  "pipeline_no_cover_wait:update_pipeline.m:fail:s/CoverWait: true/CoverWait: false/"
  "pipeline_cover_no_bypass:update_pipeline.m:fail:s/CoverBypass: true/CoverBypass: false/"
  "pipeline_turn_no_nested_add:update_pipeline.m:fail:s/TurnWaitsNested: true/TurnWaitsNested: false/"
  "pipeline_turn_no_write_less:update_pipeline.m:fail:s/TurnWaitsNoWrite: true/TurnWaitsNoWrite: false/"
  "pipeline_turn_live_adds:update_pipeline.m:fail:s/TurnLiveOnly: false/TurnLiveOnly: true/"
  "tenants_shared_word:update_tenants.m:fail:$(only 1);s/SharedWord: false/SharedWord: true/"
  "tenants_shared_spare:update_tenants.m:fail:$(only 2);s/SharedSpare: false/SharedSpare: true/"
  "tenants_turn_other:update_tenants.m:fail:$(only 1);$(other Turn)"
  "tenants_fence_other:update_tenants.m:fail:$(only 1);s/FenceOwn: true/FenceOwn: false/;s/FenceOther: false/FenceOther: true/"
  "tenants_spare_other:update_tenants.m:fail:$(only 2);$(other Spare)"
  "tenants_filter_other:update_tenants.m:fail:$(only 3);$(other Filter)"
  "tenants_no_cover_wait:update_tenants.m:fail:$(only 4);s/CoverWait: true/CoverWait: false/"
  "tenants_pipeline_turn_any:update_tenants_pipeline.m:fail:$(pattern 0);s/TurnWaitsOwn: true/TurnWaitsOwn: false/"
  "tenants_pipeline_filter_any:update_tenants_pipeline.m:fail:$(pattern 0);s/FilterWaitsOwn: true/FilterWaitsOwn: false/"
  "tenants_pipeline_flip_in_drain:update_tenants_pipeline.m:fail:$(part 0 1);$apart;s/FlipAfterDrain: true/FlipAfterDrain: false/"
  "tenants_pipeline_not_landed:update_tenants_pipeline.m:fail:$(pattern 0);s/TurnNeedsLanded: true/TurnNeedsLanded: false/"
  "tenants_pipeline_other_fence:update_tenants_pipeline.m:fail:$(pattern 1);s/FenceOwnTenant: true/FenceOwnTenant: false/"
  "tenants_pipeline_no_lock_bypass:update_tenants_pipeline.m:fail:$(pattern 0);s/LockBypass: true/LockBypass: false/"
  "tenants_pipeline_no_cover_wait:update_tenants_pipeline.m:fail:$(pattern 0);s/CoverWait: true/CoverWait: false/"
  "tenants_pipeline_cover_no_bypass:update_tenants_pipeline.m:fail:$(pattern 0);s/CoverBypass: true/CoverBypass: false/"
)

# Builds and runs one NAME:MODEL:EXPECT[:SED] item into its own folder and
# writes its result line there
run_one() {
  local name model expect edit dir result rc start seconds states cause
  IFS=: read -r name model expect edit <<< "$1"
  dir=$out/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  sed -e "${edit:-s/^//}" "$src/$model" > "$dir/model.m"

  # Generate, compile and run; a step that cannot run fails the model
  result=error
  seconds=0
  if rumur --deadlock-detection stuck --threads "$threads" --output "$dir/model.c" \
      "$dir/model.m" > "$dir/rumur.log" 2>&1 \
    && cc -std=gnu11 -O2 -mcx16 -o "$dir/verifier" "$dir/model.c" -lpthread \
      > "$dir/cc.log" 2>&1; then
    start=$(date +%s)
    timeout $limit "$dir/verifier" > "$dir/run.log" 2>&1
    rc=$?
    seconds=$(( $(date +%s) - start ))
    if [ $rc -eq 124 ]; then
      result=timeout
    elif grep -q "read of undefined value" "$dir/run.log"; then
      result=error
    elif grep -q "No error found" "$dir/run.log" && [ $rc -eq 0 ]; then
      result=pass
    elif grep -q "error(s) found" "$dir/run.log"; then
      result=fail
    fi
  fi

  states=$(grep -Eo '[0-9]+ states' "$dir/run.log" 2>/dev/null | tail -n 1)
  cause=$(grep -m1 -E 'failed|violated|deadlock|undefined' "$dir/run.log" 2>/dev/null \
    | sed -e 's/^[[:space:]]*//' -e 's#[^ ]*model[.]m:[0-9.-]*: ##')
  if [ "$result" = "$expect" ]; then
    echo "model $name: $result as expected, ${states:-no count}, ${seconds:-0} s ${cause:+($cause)}" \
      > "$dir/result.txt"
  else
    echo "model $name: $result, expected $expect, ${states:-no count} ${cause:+($cause)} (log: $dir)" \
      > "$dir/result.txt"
  fi
}

# Runs the items in JOBS lanes, then prints their results in list order,
# counting into passed and failed. A missing result line is a failure.
run_items() {
  local lane index item name
  for ((lane = 0; lane < jobs; lane++)); do
    (
      index=0
      for item in "$@"; do
        if [ $((index % jobs)) -eq $lane ]; then run_one "$item"; fi
        index=$((index + 1))
      done
    ) &
  done
  wait
  for item in "$@"; do
    name=${item%%:*}
    if grep -q "as expected" "$out/$name/result.txt" 2>/dev/null; then
      passed=$((passed + 1))
      cat "$out/$name/result.txt"
    else
      failed=$((failed + 1))
      if [ -f "$out/$name/result.txt" ]; then
        cat "$out/$name/result.txt"
      else
        echo "model $name: no result (log: $out/$name)"
      fi
    fi
  done
}

passed=0
failed=0
run_items "${runs[@]}"
echo "model: $passed passed, $failed failed"
lpm_failed=$failed

# Flow table command engine. The commit model must pass from both starting
# tables, the loaded one split by the first command's key to stay within the
# time limit, and with either stream held (events from the empty table,
# responses from the loaded one, where the sweeper has entries to remove
# although no command commits); each variant drops one rule of the engine and
# must be caught.
flow_key() {
  echo "s/FirstTable: 0/FirstTable: 1/;s/FirstKey: 1/FirstKey: $1/;s/LastKey: 3/LastKey: $1/"
}

flow_runs=(
  "flow_commit_empty:flow_commit.m:pass:s/LastTable: 1/LastTable: 0/"
  "flow_commit_loaded_1:flow_commit.m:pass:$(flow_key 1)"
  "flow_commit_loaded_2:flow_commit.m:pass:$(flow_key 2)"
  "flow_commit_loaded_3:flow_commit.m:pass:$(flow_key 3)"
  "flow_commit_no_replay:flow_commit.m:fail:s/Replay: true/Replay: false/"
  "flow_commit_no_window:flow_commit.m:fail:s/WindowCheck: true/WindowCheck: false/"
  "flow_commit_removal_since_pass:flow_commit.m:fail:s/RemovalSinceSweep: true/RemovalSinceSweep: false/"
  "flow_commit_early:flow_commit.m:fail:s/CommitWaitsWrites: true/CommitWaitsWrites: false/"
  "flow_commit_events_held:flow_commit.m:pass:s/LastTable: 1/LastTable: 0/;s/EventsHeld: false/EventsHeld: true/"
  "flow_commit_responses_held:flow_commit.m:pass:s/FirstTable: 0/FirstTable: 1/;s/ResponsesHeld: false/ResponsesHeld: true/"
  "flow_commit_turn_held_events:flow_commit.m:fail:s/LastTable: 1/LastTable: 0/;s/EventsHeld: false/EventsHeld: true/;s/TurnSkipsBlocked: true/TurnSkipsBlocked: false/"
  "flow_commit_turn_held_responses:flow_commit.m:fail:s/FirstTable: 0/FirstTable: 1/;s/ResponsesHeld: false/ResponsesHeld: true/;s/TurnSkipsBlocked: true/TurnSkipsBlocked: false/"
)

passed=0
failed=0
run_items "${flow_runs[@]}"
echo "model (flow table): $passed passed, $failed failed"
[ "$lpm_failed" -eq 0 ] && [ "$failed" -eq 0 ]
