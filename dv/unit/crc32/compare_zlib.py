import sys
import zlib

frames = 0
errors = 0
for line in sys.stdin:
    words = [int(field, 16) for field in line.split()]
    if not words:
        continue
    *payload, crc = words
    data = b"".join(word.to_bytes(4, "big") for word in payload)
    frames += 1
    if zlib.crc32(data) != crc:
        errors += 1
        if errors <= 10:
            print(f"mismatch: {line.strip()} expected {zlib.crc32(data):08x}")

ok = frames > 0 and errors == 0
print(f"{'PASS' if ok else 'FAIL'} crc32: {frames} frames, {errors} mismatches")
sys.exit(0 if ok else 1)
