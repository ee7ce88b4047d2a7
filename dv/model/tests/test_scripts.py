# Quick runs of the accuracy and operating-point scripts
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def run(script, *arguments):
    result = subprocess.run([sys.executable, os.path.join(HERE, script), *arguments],
                            capture_output=True, text=True, timeout=240)
    print(result.stdout)
    return result


def test_accuracy_quick():
    result = run("accuracy.py", "--quick", "--workers", "1")
    assert result.returncode == 0, result.stderr
    lines = [line for line in result.stdout.splitlines() if " dB " in line]
    assert len(lines) == 6
    assert all(line.rstrip().split()[-3] in ("met", "unresolved", "MISS")
               for line in lines)
    assert "misses: none" in result.stdout


def test_operating_point_quick():
    result = run("operating_point.py", "--channels", "4", "--workers", "1")
    assert result.returncode == 0, result.stderr
    assert "stage candidate histograms at 8x8 64QAM 23 dB" in result.stdout
    assert "budget 40: met" in result.stdout
