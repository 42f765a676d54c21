#!/usr/bin/env python3
"""Run a scene through the reference model alone and print its ring entries"""

import argparse
import ctypes
import os
import struct
import sys

import numpy as np


def load_scene(path):
    configs, sets, large, frames = [], [], {}, []
    with open(os.path.join(path, "config.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "config":
                configs.append([])
            else:
                configs[-1].append((int(fields[0], 16), int(fields[1], 16)))
    target = None
    with open(os.path.join(path, "tables.txt")) as handle:
        tokens = handle.read().split()
    k = 0
    while k < len(tokens):
        if tokens[k] == "set":
            sets.append({})
            target = sets[-1]
            k += 2
        elif tokens[k] == "large":
            target = large
            k += 1
        else:
            table_id, count = int(tokens[k + 1]), int(tokens[k + 2])
            target[table_id] = [int(w, 16) for w in tokens[k + 3:k + 3 + count]]
            k += 3 + count
    with open(os.path.join(path, "scene.txt")) as handle:
        for line in handle:
            _, _, config, name, count = line.split()
            raw = np.fromfile(os.path.join(path, name), np.uint8).reshape(-1, 16)
            frames.append((int(config), raw))
    return configs, sets, large, frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("library")
    parser.add_argument("scene")
    parser.add_argument("--quiet", action="store_true")
    args = parser.parse_args()
    lib = ctypes.CDLL(args.library)
    lib.mrs_model_new.restype = ctypes.c_void_p
    lib.mrs_model_apb_write.argtypes = [ctypes.c_void_p, ctypes.c_uint32, ctypes.c_uint32, ctypes.c_uint32]
    lib.mrs_model_stream_beat.argtypes = [ctypes.c_void_p, ctypes.c_uint64, ctypes.c_uint32, ctypes.c_uint32]
    lib.mrs_model_entry_count.argtypes = [ctypes.c_void_p]
    lib.mrs_model_entry.argtypes = [ctypes.c_void_p, ctypes.c_uint32, ctypes.POINTER(ctypes.c_uint32)]
    lib.mrs_model_frame_done.argtypes = [ctypes.c_void_p, ctypes.c_uint32]
    model = ctypes.c_void_p(lib.mrs_model_new())
    configs, sets, large, frames = load_scene(args.scene)

    def write(addr, data):
        if lib.mrs_model_apb_write(model, addr, data, 0xF):
            print("write 0x%03x refused" % addr)

    # Preload RC[0] and hold it against the acquisition's writes
    cube_path = os.path.join(args.scene, "range_cube.bin")
    if os.path.exists(cube_path):
        cube = np.fromfile(cube_path, np.uint8)
        rc0 = dict(configs[0])[0x140] & 0xFFFFF000
        lib.mrs_model_mem_write.argtypes = [ctypes.c_void_p, ctypes.c_uint64, ctypes.c_char_p, ctypes.c_uint64]
        lib.mrs_model_protect_range.argtypes = [ctypes.c_void_p, ctypes.c_uint64, ctypes.c_uint64]
        lib.mrs_model_mem_write(model, rc0, cube.tobytes(), len(cube))
        lib.mrs_model_protect_range(model, rc0, rc0 + len(cube))

    # Configure as the testbench does
    write(0x02C, 13)
    write(0x024, 0x20000000)
    for set_index, tables in enumerate(sets[:2]):
        for table_id, words in tables.items():
            write(0x038, table_id | (set_index << 8))
            write(0x03C, 0)
            for word in words:
                write(0x040, word)
    write(0x004, 2)
    for table_id, words in large.items():
        write(0x038, table_id)
        write(0x03C, 0)
        for word in words:
            write(0x040, word)
    write(0x004, 0)
    for addr, value in configs[0]:
        write(addr, value)
    write(0x004, 1)

    # Release the slot of every summary written so far, as its write response would
    words = (ctypes.c_uint32 * 8)()
    released = [0]

    def release():
        count = lib.mrs_model_entry_count(model)
        for k in range(released[0], count):
            lib.mrs_model_entry(model, k, words)
            if words[0] >> 30 == 2:
                lib.mrs_model_frame_done(model, words[0] & 0xFFFF)
        released[0] = count

    # Stream every frame
    for config, raw in frames:
        for row in raw:
            data, user, last = struct.unpack("<QHB5x", row.tobytes())
            if user >> 15:
                release()
            lib.mrs_model_stream_beat(model, data, user, last)
    count = lib.mrs_model_entry_count(model)
    records = 0
    for k in range(count):
        lib.mrs_model_entry(model, k, words)
        kind = words[0] >> 30
        if kind == 1:
            records += 1
            if not args.quiet:
                w = list(words)
                ddm = ""
                if w[5]:
                    ddm = " full %d rotation %d exp %d" % (((w[5] & 0xFFF) ^ 0x800) - 0x800,
                                                          (w[5] >> 16) & 0xF,
                                                          ((w[5] >> 24 & 0x1F) ^ 0x10) - 0x10)
                print("  record f%d s%d r%d d%d count %d flags 0x%02x az %d/%d az2 %d el %d snr %d/%d%s"
                      % (w[0] & 0xFFFF, (w[0] >> 16) & 0x1FFF, w[1] & 0xFF, (w[1] >> 8) & 0x7F,
                         (w[1] >> 16) & 3, w[1] >> 24, w[2] & 0xFF, ((w[2] >> 8 & 0xFF) ^ 0x80) - 0x80,
                         (w[2] >> 16) & 0xFF, w[3] & 7, (w[3] >> 16) & 0x1FF, w[4] & 0x1FF, ddm))
        else:
            w = list(words)
            print("summary frame %d records %d total %d drops %d failed %d requests %d flags 0x%03x "
                  "range_sat %d doppler_sat %d" % (w[0] & 0xFFFF, w[1] & 0x1FFF, w[1] >> 16,
                                                    w[2] & 0xFFFF, w[2] >> 16, w[3] & 0x1FFF,
                                                    (w[3] >> 16) & 0x3FF, w[4] & 0xFFFF, w[4] >> 16))
    print("%d entries, %d records" % (count, records))


if __name__ == "__main__":
    sys.exit(main())
