#!/usr/bin/env bash
# Test clip generator
#
# Usage: gen_cases.sh OUTPUT_DIR
# Writes raw 8-bit 4:2:0 clips named <clip>_<width>x<height>.yuv.

set -euo pipefail

out_dir=${1:?usage: gen_cases.sh OUTPUT_DIR}
frames=3
rate=25
sizes="64x64 96x64 72x40 200x120 8x8 40x24 32x64 64x96 256x144 256x160"

if ! command -v ffmpeg > /dev/null; then
  echo "gen_cases: ffmpeg not found" >&2
  exit 1
fi

# Locate a drawtext font
find_font() {
  local family=$1
  local file=$2
  local found=""
  if command -v fc-match > /dev/null; then
    found=$(fc-match -f '%{file}' "$family:style=Book" 2> /dev/null || true)
  fi
  case "$found" in
    */"$file") ;;
    *) found=/usr/share/fonts/truetype/dejavu/$file ;;
  esac
  if [ ! -r "$found" ]; then
    echo "gen_cases: $file not found (install fonts-dejavu-core)" >&2
    exit 1
  fi
  echo "$found"
}
font=$(find_font 'DejaVu Sans' DejaVuSans.ttf)
mono_font=$(find_font 'DejaVu Sans Mono' DejaVuSansMono.ttf)

# Pick the gradient source
if ffmpeg -hide_banner -filters 2> /dev/null | grep -q ' gradients '; then
  have_gradients=1
else
  have_gradients=0
fi

mkdir -p "$out_dir"

# Run one lavfi graph into a raw clip
make_clip() {
  local name=$1
  local size=$2
  local graph=$3
  local count=${4:-$frames}
  local file="$out_dir/${name}_${size}.yuv"
  if ! ffmpeg -hide_banner -loglevel error -nostdin -y \
    -f lavfi -i "$graph" -frames:v "$count" \
    -pix_fmt yuv420p -f rawvideo "$file"; then
    echo "gen_cases: ffmpeg failed for $name at $size" >&2
    exit 1
  fi
  local width=${size%x*}
  local height=${size#*x}
  local expected=$((width * height * 3 / 2 * count))
  local actual
  actual=$(stat -c %s "$file")
  if [ "$actual" -ne "$expected" ]; then
    echo "gen_cases: $file has $actual bytes, expected $expected" >&2
    exit 1
  fi
  echo "gen_cases: $file ($count frames, $actual bytes)"
}

for size in $sizes; do
  width=${size%x*}
  height=${size#*x}
  font_size=$((height / 2))

  make_clip testsrc2 "$size" "testsrc2=size=$size:rate=$rate"

  # Give colours and end points explicitly because their random defaults ignore the seed
  if [ "$have_gradients" -eq 1 ]; then
    make_clip gradient "$size" \
      "gradients=size=$size:rate=$rate:n=3:c0=0x102040:c1=0xE0C080:c2=0x40A060:x0=0:y0=0:x1=$((width - 1)):y1=$((height - 1)):seed=7:speed=0.05,format=yuv420p"
  else
    make_clip gradient "$size" \
      "nullsrc=size=$size:rate=$rate,geq=lum='(X+Y+N*4)*255/(W+H)':cb='128+X*64/W':cr='192-Y*64/H'"
  fi

  make_clip noise "$size" \
    "color=c=0x808080:size=$size:rate=$rate,noise=alls=80:allf=t+u:all_seed=12345"

  make_clip scroll "$size" \
    "color=c=0x203050:size=$size:rate=$rate,drawtext=fontfile=$font:text='GIVORS 2468':fontsize=$font_size:fontcolor=0xF0E080:x='4-t*100':y='(h-th)/2'"

  make_clip flat "$size" "color=c=0x5A7090:size=$size:rate=$rate"
done

# Stripes along the angle of one intra mode per frame: modes 8, 12, 16 and 17
# run along 32 * Y + A * X, modes 18, 19, 24, 28 and 29 along 32 * X + A * Y,
# with the angles A of the format specification and a period of 12 samples
angles="if(eq(N,0),5,if(eq(N,1),-5,if(eq(N,2),-21,if(eq(N,3),-26,if(eq(N,4),-32,if(eq(N,5),-26,if(eq(N,6),-5,if(eq(N,7),5,9))))))))"
make_clip stripes 96x64 \
  "nullsrc=size=96x64:rate=$rate,format=gray,geq=lum='st(0,$angles);st(1,gte(N,4));128+90*sin(2*PI*(ld(1)*(32*X+ld(0)*Y)+(1-ld(1))*(32*Y+ld(0)*X))/384)',format=yuv420p" \
  9

# Contents that no decision variant was chosen on, two frames each at 256x144
held_size=256x144

# Ramp of integer formulas, luma clipped at 255 in the bottom right corner
ramp_luma='min(255,trunc(trunc(X*255/(W-1))/2)+trunc(trunc(Y*255/(H-1))/2)+3)'
ramp_chroma='64+floor((X/SW+2*Y/SH+3)/8)'
make_clip ramp "$held_size" \
  "nullsrc=size=$held_size:rate=$rate,format=yuv420p,geq=lum='$ramp_luma':cb='$ramp_chroma':cr='$ramp_chroma'" \
  2

# Eight still bars under a box and a disc that move by (3, 2) per frame and
# invert the bars in 8-sample diagonal stripes that move with them
bar_index='st(1,floor(8*X/W))'
bar_shapes='st(2,X/SW-3*N);st(3,Y/SH-2*N);st(5,max(between(ld(2),40,87)*between(ld(3),36,67),lte((ld(2)-180)*(ld(2)-180)+(ld(3)-84)*(ld(3)-84),576))*eq(mod(floor((ld(2)+ld(3))/8),2),0))'
bar_luma='if(lt(ld(1),4),if(lt(ld(1),2),if(lt(ld(1),1),235,210),if(lt(ld(1),3),170,145)),if(lt(ld(1),6),if(lt(ld(1),5),106,81),if(lt(ld(1),7),41,16)))'
bar_expr() {
  echo "$bar_index;$bar_shapes;st(4,$1);if(ld(5),255-ld(4),ld(4))"
}
make_clip bars "$held_size" \
  "nullsrc=size=$held_size:rate=$rate,format=yuv420p,geq=lum='$(bar_expr "$bar_luma")':cb='$(bar_expr '40+25*ld(1)')':cr='$(bar_expr '200-20*ld(1)')'" \
  2

# Write twelve lines of text, each at least 56 characters long
words=(CABAC TREE SPLIT MOTION SLICE GIVORS LAMBDA INTRA PLANAR ANGULAR RANGE QUADTREE VECTOR CODING
  UNIT 0123456789 ENCODER)
text_file="$out_dir/text_lines.txt"
: > "$text_file"
for ((line = 0; line < 12; line++)); do
  text=""
  word=$((line * 5))
  while [ ${#text} -lt 56 ]; do
    text+="${words[word % ${#words[@]}]} "
    word=$((word + 3))
  done
  echo "$text" >> "$text_file"
done

# Scroll the text left by 4 samples per frame
make_clip text "$held_size" \
  "color=c=0x203050:size=$held_size:rate=$rate,format=yuv420p,drawtext=fontfile=$mono_font:textfile=$text_file:fontsize=10:fontcolor=0xF0E080:x=4-4*n:y=2" \
  2

# Hash each sample position into a uniform level. The hash is exact in double
# precision and takes no random state, so no thread count of geq changes it.
hash_prime=67108859
hash_round="st(0,mod(ld(0)*ld(0)+12345,$hash_prime))"
sample_hash() {
  echo "st(0,mod((X+256*Y+65536*N+$1)*7919+104729,$hash_prime));$hash_round;$hash_round;$hash_round"
}
uniform_expr() {
  echo "$(sample_hash "$1");floor(ld(0)*256/$hash_prime)"
}
make_clip uniform "$held_size" \
  "nullsrc=size=$held_size:rate=$rate,format=yuv420p,geq=lum='$(uniform_expr 0)':cb='$(uniform_expr 1048576)':cr='$(uniform_expr 2097152)'" \
  2

# Cycle test contents at both cycle test sizes: uniform and binary noise from
# the same hash, and waves of period 59 that are the same in every frame
binary_expr() {
  echo "$(sample_hash "$1");255*gte(2*ld(0),$hash_prime)"
}
make_clip uniform 256x160 \
  "nullsrc=size=256x160:rate=$rate,format=yuv420p,geq=lum='$(uniform_expr 0)':cb='$(uniform_expr 1048576)':cr='$(uniform_expr 2097152)'"

# Take chroma at the luma position of its sample, and truncate toward zero
wave_angle='(4*PI/70+0.02)'
wave_expr() {
  echo "128+trunc($1*sin(2*PI*($2*cos($wave_angle)+$3*sin($wave_angle)+1)/59))"
}
for size in 256x160 256x144; do
  make_clip binary "$size" \
    "nullsrc=size=$size:rate=$rate,format=yuv420p,geq=lum='$(binary_expr 3145728)':cb='$(binary_expr 4194304)':cr='$(binary_expr 5242880)'"
  make_clip waves "$size" \
    "nullsrc=size=$size:rate=$rate,format=yuv420p,geq=lum='$(wave_expr 90 X Y)':cb='$(wave_expr 30 X/SW Y/SH)':cr='$(wave_expr 30 X/SW Y/SH)'"
done

# Dense scrolling text: 16 lines of small glyphs that fill the picture and move
# 4 samples left per frame, from a fixed line generator
awk 'BEGIN {
  symbols = "ABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789  "
  state = 7
  for (line = 0; line < 16; line++) {
    text = ""
    for (i = 0; i < 64; i++) {
      state = (state * 75 + 74) % 65537
      text = text substr(symbols, state % length(symbols) + 1, 1)
    }
    print text
  }
}' > "$out_dir/dense_text_lines.txt"
make_clip dense_text 256x160 \
  "color=c=0x203050:size=256x160:rate=$rate,drawtext=fontfile=$font:textfile=$out_dir/dense_text_lines.txt:fontsize=9:line_spacing=1:fontcolor=0xF0E080:x='4-t*100':y=0"

echo "gen_cases: done"
