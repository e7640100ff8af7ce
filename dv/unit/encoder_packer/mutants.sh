#!/usr/bin/env bash
# Planted faults in copies of the encoder, packer and buffer; each must fail its test.
# Usage (from the repository root): dv/unit/encoder_packer/mutants.sh WORK_DIR
set -u -o pipefail

if [[ $# -ne 1 ]]; then
  echo "usage: $0 WORK_DIR" >&2
  exit 2
fi
work=$(realpath -m "$1")
mkdir -p "$work"
survivors=0
total=0

units=(nd_encoder_tree.sv nd_hitmap_encoder.sv nd_stream_packer.sv nd_payload_buffer.sv)

# mutant NAME TEST FILE FROM TO: replace the first FROM in a copy of FILE
mutant() {
  local name=$1 test=$2 file=$3 from=$4 to=$5
  local dir=$work/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  cp "rtl/periphery/$file" "$dir/$file"
  if ! python3 - "$dir/$file" "$from" "$to" << 'EOF'; then
import sys
path, old, new = sys.argv[1:]
text = open(path).read()
if old not in text:
    sys.exit(1)
open(path, "w").write(text.replace(old, new, 1))
EOF
    echo "BROKEN   $name: pattern not found in $file"
    survivors=$((survivors + 1))
    total=$((total + 1))
    return
  fi

  {
    echo "-f rtl/pkg.f"
    echo "-f rtl/common.f"
    for unit in "${units[@]}"; do
      if [[ $unit == "$file" ]]; then echo "$dir/$unit"; else echo "rtl/periphery/$unit"; fi
    done
    echo "dv/unit/$test/tb_$test.sv"
  } > "$dir/files.f"

  local result
  result=$(make --no-print-directory test T="$test" "${test}_FILES=$dir/files.f" "${test}_SEEDS=1" \
    BUILD_DIR="$dir/build" 2>&1 | grep -E '^[0-9]+ passed, [0-9]+ failed$' | tail -n 1)
  total=$((total + 1))
  if [[ $result == "1 passed, 0 failed" ]]; then
    echo "SURVIVED $name"
    survivors=$((survivors + 1))
  elif [[ $result == "0 passed, 1 failed" ]]; then
    echo "killed   $name"
  else
    echo "UNKNOWN  $name: $result"
    survivors=$((survivors + 1))
  fi
}

# Encoder
mutant tree_table encoder_packer nd_encoder_tree.sv \
  "short_pattern  = 2'b01;
        middle_pattern = 2'b11;" \
  "short_pattern  = 2'b01;
        middle_pattern = 2'b10;"
mutant tree_table_6 encoder_packer nd_encoder_tree.sv \
  "      default: begin" \
  "      3'd6: begin
        short_pattern  = 2'b10;
        middle_pattern = 2'b01;
      end
      default: begin"
mutant half_bit encoder_packer nd_hitmap_encoder.sv \
  "assign record_half = in_item_i.region[1];" \
  "assign record_half = in_item_i.region[0];"
mutant no_split encoder_packer nd_hitmap_encoder.sv \
  "      && !accumulator_regions_q[record_region];" \
  "      ;"
mutant next_row encoder_packer nd_hitmap_encoder.sv \
  "{1'b0, stage1_item_q.row} == next_row" \
  "{1'b0, stage1_item_q.row} == next_row + 1'b1"
mutant tot_order encoder_packer nd_hitmap_encoder.sv \
  "tot_slot_d[pixel] = count[TotWidth-1:0];" \
  "tot_slot_d[pixel] = 4'd15 - count[TotWidth-1:0];"
mutant header_flags encoder_packer nd_hitmap_encoder.sv \
  "              in_item_i.entry.self_trigger,
              1'b0," \
  "              1'b0,
              in_item_i.entry.self_trigger,"
mutant timeout_column encoder_packer nd_hitmap_encoder.sv \
  "current_column_d = {1'b0, stage1_item_q.token_column};" \
  "current_column_d = current_column_q;"
mutant split_point encoder_packer nd_hitmap_encoder.sv \
  "two_fields = (joined_length > JoinedLengthWidth'(PayloadWidth));" \
  "two_fields = (joined_length > JoinedLengthWidth'(PayloadWidth - 8));"
mutant marker_as_event encoder_packer nd_hitmap_encoder.sv \
  "first_field.is_event = !(stage3_has_token_q && (stage3_token_kind_q == BuildMarker));" \
  "first_field.is_event = 1'b1;"
mutant mode_sampling encoder_packer nd_hitmap_encoder.sv \
  "      if (in_item_i.kind == BuildHeader) begin
        event_mode_d = mode_i;" \
  "      if (in_item_i.kind != BuildMarker) begin
        event_mode_d = mode_i;"

# Packer
mutant lane_number encoder_packer nd_stream_packer.sv \
  "end else if (payload_index_q < PayloadIndexWidth'(lane_count)) begin" \
  "end else if (payload_index_q < PayloadIndexWidth'(1)) begin"
mutant mode_close encoder_packer nd_stream_packer.sv \
  "      && (in_field_i.mode != stream_mode_q);" \
  "      && 1'b0;"
mutant idle_close encoder_packer nd_stream_packer.sv \
  "assign output_idle = !in_valid_i && buffer_empty_i;" \
  "assign output_idle = 1'b0;"
mutant limit_close encoder_packer nd_stream_packer.sv \
  "assign limit_reached = (event_count_q >= event_limit_q);" \
  "assign limit_reached = (event_count_q > event_limit_q);"
mutant padding encoder_packer nd_stream_packer.sv \
  "|| (lane_phase_q != '0)));" \
  "));"
mutant marker_stream_mode encoder_packer nd_stream_packer.sv \
  "assign opening_mode = in_field_i.is_event ? in_field_i.mode : last_mode_q;" \
  "assign opening_mode = in_field_i.mode;"
mutant stream_number encoder_packer nd_stream_packer.sv \
  "stream_number_d = stream_number_q + 1'b1;" \
  "stream_number_d = stream_number_q + 2'd2;"

# Payload buffer
mutant bypass_order payload_buffer nd_payload_buffer.sv \
  "(stored_q == '0) && !read_pending_q && queue_ready;" \
  "(stored_q == '0) && queue_ready;"
mutant read_credit payload_buffer nd_payload_buffer.sv \
  "< (QueueCountWidth + 1)'(QueueDepth));" \
  "<= (QueueCountWidth + 1)'(QueueDepth));"

echo "$((total - survivors)) of $total mutants killed"
[[ $survivors -eq 0 ]]
