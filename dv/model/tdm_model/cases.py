# Directed channel cases
import json

import numpy as np

from .job import Job
from .stimulus import Case


def _pairs(values):
    values = np.asarray(values)
    return np.stack([values.real, values.imag], axis=-1).tolist()


def _complex(pairs):
    array = np.asarray(pairs, dtype=float)
    return array[..., 0] + 1j * array[..., 1]


def case_record(case, draw):
    return {
        "draw": draw,
        "condition": float(np.linalg.cond(case.H)),
        "nvar": case.nvar,
        "nvar_q": case.nvar_q,
        "H": _pairs(case.H),
        "H_q": case.H_q.tolist(),
        "y": _pairs(case.y),
        "y_q": case.y_q.tolist(),
        "x": _pairs(case.x),
        "bits": case.bits.tolist(),
    }


def write_cases(path, header, job, records):
    document = dict(header)
    document["job"] = {name: getattr(job, name) for name in (
        "layers", "mods", "m", "c", "adaptive_en", "lll_en", "delta", "swap_cap", "llr_scale")}
    document["job"]["mods"] = list(job.mods)
    document["draws"] = records

    # write one key a line so that the file stays readable
    lines = ["{"]
    for name in ("comment", "point", "seed", "job"):
        lines.append(f" {json.dumps(name)}: {json.dumps(document[name])},")
    lines.append(' "draws": [')
    for index, record in enumerate(records):
        lines.append("  {")
        items = list(record.items())
        for number, (name, value) in enumerate(items):
            end = "," if number < len(items) - 1 else ""
            lines.append(f"   {json.dumps(name)}: {json.dumps(value)}{end}")
        lines.append("  }" + ("," if index < len(records) - 1 else ""))
    lines.append(" ]")
    lines.append("}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def load_cases(path):
    # returns the job and one Case per draw
    with open(path) as handle:
        document = json.load(handle)
    job = Job(**document["job"])
    cases = []
    for record in document["draws"]:
        cases.append(Case(
            H=_complex(record["H"]), nvar=float(record["nvar"]),
            bits=np.asarray(record["bits"], dtype=np.int64), x=_complex(record["x"]),
            y=_complex(record["y"]), H_q=np.asarray(record["H_q"], dtype=np.int64),
            y_q=np.asarray(record["y_q"], dtype=np.int64), nvar_q=int(record["nvar_q"])))
    return job, cases, document
