import sys
from collections import defaultdict

passed = 0
failed = 0


def report(ok, name, detail):
    global passed, failed
    print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
    if ok:
        passed += 1
    else:
        failed += 1


streams = defaultdict(list)
for line in sys.stdin:
    fields = line.split()
    if fields and fields[0] == "y":
        streams[int(fields[1])].append([int(field) for field in fields[3:]])
        continue
    sys.stdout.write(line)
    if line.startswith("PASS "):
        passed += 1
    elif line.startswith("FAIL "):
        failed += 1

try:
    import numpy as np
    from scipy.signal import lfilter, lfiltic
except ImportError as error:
    report(False, "lfilter", f"scipy is missing ({error})")
    streams = {}
else:
    if not streams:
        report(False, "lfilter", "no samples in the dump")


def reference(rows):
    """Output in counts of lfilter([g, -g*a], [1, -b]) over one slot's stream."""
    output = np.zeros(len(rows))
    start = 0
    y_last = x_last = 0.0
    while start < len(rows):
        prime, a_code, b_code, g_code = rows[start][:4]
        end = start + 1
        while end < len(rows) and not rows[end][0] and rows[end][1:4] == rows[start][1:4]:
            end += 1
        a = a_code / 65536.0
        b = b_code / 65536.0
        g = g_code / 1024.0
        numerator = [g, -g * a]
        denominator = [1.0, -b]
        x = np.array([row[4] for row in rows[start:end]], dtype=float)
        if prime:
            output[start] = x[0]
            initial = lfiltic(numerator, denominator, y=[x[0]], x=[x[0]])
            if end - start > 1:
                output[start + 1:end] = lfilter(numerator, denominator, x[1:], zi=initial)[0]
        else:
            initial = lfiltic(numerator, denominator, y=[y_last], x=[x_last])
            output[start:end] = lfilter(numerator, denominator, x, zi=initial)[0]
        y_last = output[end - 1]
        x_last = x[-1]
        start = end
    return output


for slot in sorted(streams):
    rows = streams[slot]
    hardware = np.array([row[5] for row in rows], dtype=float) / 256.0
    error = np.abs(hardware - reference(rows))
    fraction = float(np.mean(error <= 1.0))
    report(fraction >= 0.999, "lfilter",
           f"slot {slot}, {100.0 * fraction:.4f}% of {len(rows)} within 1 count, "
           f"worst {float(np.max(error)):.4f}")

print(f"{passed} passed, {failed} failed")
sys.exit(0 if failed == 0 and passed > 0 else 1)
