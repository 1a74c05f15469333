#!/usr/bin/env bash
# Builds and checks the update ordering models and the flow table's commit
# model, each with its weakened variants.
# Usage: run_models.sh MODEL_DIR OUT_DIR THREADS
set -u

src=$1
out=$2
threads=$3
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

# A wait of the two-tenant model that covers the other tenant, not its own
other() {
  echo "s/$1WaitsOwn: true/$1WaitsOwn: false/;s/$1WaitsOther: false/$1WaitsOther: true/"
}

# Each run is NAME:MODEL:EXPECT[:SED], EXPECT pass or fail. A variant
# weakens one rule through its constants and must be caught. The pipelined
# fence writes filter words ahead of the responses; it must hold with its
# fence and fail without it. Without the wait for an earlier DELETE of a
# covering route, the nested pair of DELETEs breaks the property in both
# message models. The two-tenant variants either share a
# filter word or spare between the tenants, or make a per-tenant wait cover
# the other tenant instead of its own.
runs=(
  "messages:update_messages.m:pass"
  "pipeline:update_pipeline.m:pass"
  "tenants_replacement:update_tenants.m:pass:$(only 1)"
  "tenants_spare:update_tenants.m:pass:$(only 2)"
  "tenants_one_word:update_tenants.m:pass:$(only 3)"
  "tenants_delete_pair:update_tenants.m:pass:$(only 4)"
  "tenants_pipeline_aab:update_tenants_pipeline.m:pass:$(pattern 0)"
  "tenants_pipeline_aba:update_tenants_pipeline.m:pass:$(pattern 1)"
  "tenants_pipeline_abb:update_tenants_pipeline.m:pass:$(pattern 2)"
  "messages_no_fence:update_messages.m:fail:$(only 1);s/DeleteFence: true/DeleteFence: false/"
  "messages_turn_no_wait:update_messages.m:fail:$(only 1);s/TurnWaitsAdds: true/TurnWaitsAdds: false/"
  "messages_no_cover_wait:update_messages.m:fail:$(only 9);s/CoverWait: true/CoverWait: false/"
  "messages_no_spare_wait:update_messages.m:fail:$(only 5);s/SpareWait: true/SpareWait: false/"
  "messages_spare_rest_zero:update_messages.m:fail:$(only 5);s/SpareRest: Dead/SpareRest: Zero/;s/FreeNeedsDead: true/FreeNeedsDead: false/"
  "messages_free_any_length:update_messages.m:fail:$(only 7);s/FreeNeedsDead: true/FreeNeedsDead: false/"
  "messages_table_zero:update_messages.m:fail:$(only 6);s/TableFill: Dead/TableFill: Zero/;s/FreeNeedsDead: true/FreeNeedsDead: false/"
  "messages_pipelined_fence:update_messages.m:pass:s/PipelinedFence: false/PipelinedFence: true/"
  "messages_pipelined_no_fence:update_messages.m:fail:$(only 8);s/PipelinedFence: false/PipelinedFence: true/;s/DeleteFence: true/DeleteFence: false/"
  "pipeline_queue_at_free:update_pipeline.m:fail:s/QueueAtStart: true/QueueAtStart: false/"
  "pipeline_no_lock_bypass:update_pipeline.m:fail:s/LockBypass: true/LockBypass: false/"
  "pipeline_fence_drops_decision:update_pipeline.m:fail:s/FenceMergesDecision: true/FenceMergesDecision: false/"
  "tenants_shared_word:update_tenants.m:fail:$(only 1);s/SharedWord: false/SharedWord: true/"
  "tenants_shared_spare:update_tenants.m:fail:$(only 2);s/SharedSpare: false/SharedSpare: true/"
  "tenants_turn_other:update_tenants.m:fail:$(only 1);$(other Turn)"
  "tenants_fence_other:update_tenants.m:fail:$(only 1);s/FenceOwn: true/FenceOwn: false/;s/FenceOther: false/FenceOther: true/"
  "tenants_spare_other:update_tenants.m:fail:$(only 2);$(other Spare)"
  "tenants_filter_other:update_tenants.m:fail:$(only 3);$(other Filter)"
  "tenants_no_cover_wait:update_tenants.m:fail:$(only 4);s/CoverWait: true/CoverWait: false/"
  "tenants_pipeline_turn_any:update_tenants_pipeline.m:fail:$(pattern 0);s/TurnWaitsOwn: true/TurnWaitsOwn: false/"
  "tenants_pipeline_filter_any:update_tenants_pipeline.m:fail:$(pattern 0);s/FilterWaitsOwn: true/FilterWaitsOwn: false/"
  "tenants_pipeline_flip_in_drain:update_tenants_pipeline.m:fail:$(pattern 0);s/FlipAfterDrain: true/FlipAfterDrain: false/"
  "tenants_pipeline_not_landed:update_tenants_pipeline.m:fail:$(pattern 0);s/TurnNeedsLanded: true/TurnNeedsLanded: false/"
  "tenants_pipeline_other_fence:update_tenants_pipeline.m:fail:$(pattern 1);s/FenceOwnTenant: true/FenceOwnTenant: false/"
  "tenants_pipeline_no_lock_bypass:update_tenants_pipeline.m:fail:$(pattern 0);s/LockBypass: true/LockBypass: false/"
)

# Builds and runs each NAME:MODEL:EXPECT[:SED] item, counting into passed
# and failed
run_items() {
  local item name model expect edit dir result rc start seconds states cause
  for item in "$@"; do
    IFS=: read -r name model expect edit <<< "$item"
    dir=$out/$name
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
      passed=$((passed + 1))
      echo "model $name: $result as expected, ${states:-no count}, ${seconds:-0} s ${cause:+($cause)}"
    else
      failed=$((failed + 1))
      echo "model $name: $result, expected $expect, ${states:-no count} ${cause:+($cause)} (log: $dir)"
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
# time limit; each variant drops one rule of the engine and must be caught.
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
)

passed=0
failed=0
run_items "${flow_runs[@]}"
echo "model (flow table): $passed passed, $failed failed"
[ "$lpm_failed" -eq 0 ] && [ "$failed" -eq 0 ]
