#!/usr/bin/env python3
"""Checks of a gate-level top-level run: the model, the stream and ffmpeg's decode."""
import os
import sys

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests",
                                "cases"))
import check  # noqa: E402
import testfile  # noqa: E402


def main():
    outdir, test_path, model_state = sys.argv[1], sys.argv[2], sys.argv[3]
    keys = testfile.load(test_path)
    skip = set(testfile.error_frames(keys))
    checks = check.Checks()
    path = lambda name: os.path.join(outdir, name)

    # The model alone
    model_files = [path(name) for name in ("model.hevc", "model.yuv")]
    model_ok = model_state == "ran" and all(os.path.exists(name) for name in model_files)
    if model_ok:
        ok, message = check.decode(path("model.hevc"), path("model_decoded.yuv"), keys)
        if ok:
            ok, message = check.compare_decoded(path("model_decoded.yuv"), path("model.yuv"),
                                                keys, set())
        checks.verdict("model_decode", ok, message)
    else:
        checks.verdict("model_decode", False, f"model {model_state}")

    check.testbench_verdict(outdir, checks)

    # Netlist stream against the model's, byte for byte
    stream = check.read_bytes(path("rtl.hevc")) if os.path.exists(path("rtl.hevc")) else b""
    if model_ok:
        ok, message = check.compare_streams(check.without_frames(stream, skip),
                                            check.without_frames(
                                                check.read_bytes(path("model.hevc")), skip))
        checks.verdict("stream", ok, message)
    else:
        checks.verdict("stream", False, f"no model stream, model {model_state}")

    # Netlist stream decoded against the reconstruction it wrote to memory
    if not stream:
        checks.verdict("rtl_decode", False, "no stream from the netlist")
    else:
        ok, message = check.decode(path("rtl.hevc"), path("rtl_decoded.yuv"), keys)
        if ok:
            ok, message = check.compare_decoded(path("rtl_decoded.yuv"), path("rtl.yuv"), keys,
                                                skip)
        checks.verdict("rtl_decode", ok, message)

    # The netlist keeps none of the nets the decision trace is read from
    print("trace: not compared at gate level")

    print(f"{checks.failed} checks failed")
    sys.exit(1 if checks.failed else 0)


if __name__ == "__main__":
    main()
