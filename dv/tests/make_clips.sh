#!/usr/bin/env bash
# usage: make_clips.sh CLIP_LIST OUTPUT_DIR
set -euo pipefail

list=$1
out=$2
mkdir -p "$out"
command -v ffmpeg > /dev/null || { echo "make_clips: ffmpeg is not installed" >&2; exit 1; }

status=0
while read -r name size frames format graph; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  width=${size%x*}
  height=${size#*x}
  case $format in
    yuv420p) bytes=1 ;;
    yuv420p10le) bytes=2 ;;
    *) echo "make_clips: $name has unknown format $format" >&2; status=1; continue ;;
  esac

  # The random sources of the lavfi graph draw other samples on another processor count, so the
  # count is forced to one to make the clips alike on every machine.
  file=$out/$name.yuv
  if ! ffmpeg -nostdin -hide_banner -loglevel error -cpucount 1 -filter_threads 1 -f lavfi \
    -i "$graph" \
    -frames:v "$frames" -pix_fmt "$format" -f rawvideo -y "$file.part"; then
    echo "make_clips: ffmpeg failed on $name" >&2
    status=1
    continue
  fi
  expected=$((width * height * 3 / 2 * bytes * frames))
  actual=$(stat -c %s "$file.part")
  if [[ $actual -ne $expected ]]; then
    echo "make_clips: $name has $actual bytes, expected $expected for $size" >&2
    rm -f "$file.part"
    status=1
    continue
  fi
  mv "$file.part" "$file"
done < "$list"
exit $status
