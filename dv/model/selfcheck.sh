#!/usr/bin/env bash
# Model alone: ffmpeg must decode every stream to exactly the model's reconstruction
set -u

out=${1:-build/model/check}
here=$(cd "$(dirname "$0")" && pwd)
model=$here/../../build/model/alr_model
mkdir -p "$out"
failed=0

# name width height format frames source random-seed extra-keys
cases=(
  "i64_nv12       64   64 nv12 1 testsrc2   0 "
  "p64_nv12       64   64 nv12 3 testsrc2   0 "
  "p72x40_p010    72   40 p010 3 mandelbrot 0 conf_right=2:conf_bottom=4"
  "p64x1080_nv12  64 1080 nv12 2 testsrc2   0 conf_bottom=8"
  "p64_p010       64   64 p010 3 testsrc2   0 "
  "p72x40_nv12    72   40 nv12 3 testsrc2   0 conf_right=8"
  "p64x1080_p010  64 1080 p010 2 mandelbrot 0 conf_bottom=8"
  "rand64_nv12    64   64 nv12 4 testsrc2   1 qg_depth=2"
  "rand72x40_p010 72   40 p010 4 mandelbrot 2 qg_depth=1:conf_right=2"
  "rand64x1080    64 1080 nv12 2 testsrc2   3 qg_depth=2:conf_bottom=8"
  "rand96_p010    96   96 p010 4 testsrc2   4 amp=0:qp=22:qg_depth=2"
  "rand_nosao     80   48 nv12 4 mandelbrot 5 sao=0:tmvp=0:qp=40"
  "rand_nodbk     64   48 p010 4 testsrc2   6 dbk=0:qp=12:force_idr=2"
  "rand_lowqp     48   48 nv12 3 testsrc2   7 qp=0:min_qp=0:max_qp=8:qg_depth=2"
  "rand_highqp    48   48 p010 3 mandelbrot 8 qp=51:min_qp=-12:qg_depth=1:idr_period=2"
  "rand1088_p010 1920 1088 p010 2 mandelbrot 5 qp=20:qg_depth=1:conf_bottom=8"
  "noise_qp0      64   64 nv12 2 noise      0 qp=0:qg_depth=1"
  "noise_p010     64   32 p010 2 noise      0 qp=-12:min_qp=-12"
  "mandel_p010   128   96 p010 3 mandelbrot 0 qp=27:qg_depth=2:amp=0"
  "testsrc_idr   160   64 nv12 4 testsrc2   0 qp=37:idr_period=3:tmvp=0"
  "sao_nodbk      96   64 nv12 3 mandelbrot 0 dbk=0:qp=37"
  "sao_p010       72   40 p010 3 testsrc2   0 qp=30:qg_depth=2:conf_right=2"
  "aq_fixed       64   64 nv12 3 testsrc2   0 aq=1:qg_depth=2:qp=27"
  "cbr_cut       128   96 nv12 8 cut        0 rc_mode=cbr:rc_frame_bits=4000:rc_ctu_bits=333:qp=30:min_qp=20"
  "cbr_aq_p010    96   64 p010 5 mandelbrot 0 rc_mode=cbr:rc_frame_bits=1500:rc_ctu_bits=250:qp=36:aq=1:qg_depth=2"
  "vbr_aq        128   64 nv12 5 testsrc2   0 rc_mode=vbr:rc_frame_bits=3000:rc_ctu_bits=375:rc_peak_bits=6000:aq=1:qg_depth=1"
  "cbr_cut_noise 128   96 nv12 7 cut_noise  0 rc_mode=cbr:rc_frame_bits=3000:rc_ctu_bits=250:qp=32:min_qp=20"
  "roi_cbr_p010  128   96 p010 4 mandelbrot 0 rc_mode=cbr:rc_frame_bits=4000:rc_ctu_bits=333:qp=30:min_qp=-12:roi=1:aq=1:qg_depth=1"
  "refresh_nv12  160   96 nv12 9 testsrc2   0 qp=30:refresh_width=1"
  "refresh_pan   192   64 p010 6 pan        0 qp=32:refresh_width=2"
)

for entry in "${cases[@]}"; do
  read -r name width height format frames source seed extra <<< "$entry"
  dir=$out/$name
  mkdir -p "$dir"
  {
    echo "width = $width"
    echo "height = $height"
    echo "format = $format"
    echo "frames = $frames"
    if [ -n "${extra:-}" ]; then
      tr ':' '\n' <<< "$extra" | sed 's/=/ = /'
    fi
  } > "$dir/case.test"

  # ROI map of random offsets, clamped by the model as alr_fetch clamps them
  if grep -q "^roi = 1" "$dir/case.test"; then
    python3 -c "import random, sys; random.seed(sys.argv[2]); open(sys.argv[1], 'wb').write(
      bytes(random.randrange(256) for _ in range(int(sys.argv[3]))))" \
      "$dir/roi.bin" "$name" $(( ((width + 31) / 32) * ((height + 31) / 32) ))
    echo "roi_file = roi.bin" >> "$dir/case.test"
  fi

  pix=nv12
  [ "$format" = p010 ] && pix=p010le
  graph="$source=size=${width}x${height}:rate=25"
  if [ "$source" = noise ]; then
    graph="color=c=gray:size=${width}x${height}:rate=25,noise=alls=100:allf=t+u"
  fi
  if [ "$source" = cut_noise ]; then
    graph="testsrc2=size=${width}x${height}:rate=25:duration=0.12[a];"
    graph+="color=c=gray:size=${width}x${height}:rate=25,noise=alls=100:allf=t+u[b];"
    graph+="[a][b]concat=n=2:v=1:a=0"
  fi
  # Whole-sample pan whose vectors point right, toward the refresh band
  if [ "$source" = pan ]; then
    graph="mandelbrot=size=$((width + 64))x$((height + 32)):rate=25,"
    graph+="crop=${width}:${height}:x='5*n':y='16-2*n'"
  fi
  if [ "$source" = cut ]; then
    graph="testsrc2=size=${width}x${height}:rate=25:duration=0.16[a];"
    graph+="color=c=black:size=${width}x${height}:rate=25[b];[a][b]concat=n=2:v=1:a=0"
  fi
  if ! ffmpeg -nostdin -v error -y -f lavfi -i "$graph" \
      -frames:v "$frames" -pix_fmt "$pix" -f rawvideo "$dir/source.yuv" 2> "$dir/source.log"; then
    echo "FAIL $name (source could not be made)"
    failed=1
    continue
  fi

  args=()
  [ "$seed" != 0 ] && args=(-r "$seed")
  if ! "$model" "${args[@]}" "$dir/case.test" "$dir/source.yuv" "$dir/model" > "$dir/model.log" 2>&1; then
    echo "FAIL $name (model: $(tail -n 1 "$dir/model.log"))"
    failed=1
    continue
  fi

  if python3 "$here/decode_check.py" "$dir/case.test" "$dir/model.hevc" "$dir/model.yuv" \
      > "$dir/decode.log" 2>&1; then
    echo "PASS $name"
  else
    echo "FAIL $name ($(tail -n 1 "$dir/decode.log"))"
    failed=1
  fi

  # A decoder that joins at a band wrap with other pictures must recover the refreshed area
  if grep -q "refresh_width = [1-9]" "$dir/case.test"; then
    if python3 "$here/refresh_check.py" "$model" "$dir/case.test" "$dir/source.yuv" \
        "$dir/model" > "$dir/refresh.log" 2>&1; then
      echo "PASS ${name}_recovery"
    else
      echo "FAIL ${name}_recovery ($(tail -n 1 "$dir/refresh.log"))"
      failed=1
    fi
  fi

  # Rate target of CBR after the first picture: stream size within F + F/4, buffer within F
  if grep -q "rc_mode = cbr" "$dir/case.test"; then
    frame_bits=$(sed -n 's/^rc_frame_bits = //p' "$dir/case.test")
    verdict=$(awk -v f="$frame_bits" '
      /^picture / && $2 > 0 {
        pictures++
        if (8 * $7 > f + int(f / 4)) over = over " " $2 " (" 8 * $7 " bits)"
        if ($9 > f) full = full " " $2 " (" $9 ")"
      }
      END {
        if (!pictures) { print "no picture after the first"; exit }
        if (over != "" || full != "") print "over 1.25 F in" over "; buffer over F in" full
      }' "$dir/model.log")
    if [ -z "$verdict" ]; then
      echo "PASS ${name}_rate"
    else
      echo "FAIL ${name}_rate ($verdict)"
      failed=1
    fi
  fi
done

exit $failed
