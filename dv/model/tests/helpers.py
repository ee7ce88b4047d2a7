# Shared test fixtures
import numpy as np

from tdm_model import stimulus
from tdm_model.job import Job


def random_case(rng, layers, mods, ebn0_db=20.0, count=16, **job_fields):
    job = Job(layers=layers, mods=tuple(mods), **job_fields)
    channel = stimulus.rayleigh_channel(rng, layers)
    case = stimulus.transmit(rng, channel, job, ebn0_db, count)
    return job, case
