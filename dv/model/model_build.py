import ctypes
import glob
import os
import subprocess

MODEL_DIR = os.path.dirname(os.path.abspath(__file__))
REPO_ROOT = os.path.dirname(os.path.dirname(MODEL_DIR))
BUILD_DIR = os.path.join(REPO_ROOT, "build", "refmodel")
CFLAGS = ["-O2", "-std=gnu11", "-Wall", "-Wextra"]


def model_sources():
    return sorted(glob.glob(os.path.join(MODEL_DIR, "mel_*.c")))


def compile_library():
    # a name per process, because tests build in parallel
    os.makedirs(BUILD_DIR, exist_ok=True)
    target = os.path.join(BUILD_DIR, f"libmel_model.{os.getpid()}.so")
    cc = os.environ.get("CC", "gcc")
    subprocess.run([cc, *CFLAGS, "-fPIC", "-shared", "-o", target, *model_sources(), "-lm"],
                   check=True)
    return target


def compile_program(source, name):
    os.makedirs(BUILD_DIR, exist_ok=True)
    target = os.path.join(BUILD_DIR, f"{name}.{os.getpid()}")
    cc = os.environ.get("CC", "gcc")
    subprocess.run([cc, *CFLAGS, "-I", MODEL_DIR, "-o", target,
                    os.path.join(MODEL_DIR, source), *model_sources(), "-lm"],
                   check=True)
    return target


def load_library():
    path = compile_library()
    lib = ctypes.CDLL(path)
    os.remove(path)
    u32 = ctypes.c_uint32
    for name in ("mel_model_fp_mul", "mel_model_fp_add"):
        getattr(lib, name).argtypes = [u32, u32]
        getattr(lib, name).restype = u32
    lib.mel_model_fp_fma.argtypes = [u32, u32, u32]
    lib.mel_model_fp_fma.restype = u32
    for name in ("mel_model_bf16_to_fp32", "mel_model_exp", "mel_model_recip"):
        getattr(lib, name).argtypes = [u32]
        getattr(lib, name).restype = u32
    lib.mel_model_fp32_to_bf16.argtypes = [u32, ctypes.c_int]
    lib.mel_model_fp32_to_bf16.restype = u32
    lib.mel_model_fmap.argtypes = [u32, ctypes.c_int, ctypes.c_int, ctypes.c_int]
    lib.mel_model_fmap.restype = u32
    lib.mel_model_fp8_widen.argtypes = [u32]
    lib.mel_model_fp8_widen.restype = u32
    lib.mel_model_fp8_input.argtypes = [u32, u32]
    lib.mel_model_fp8_input.restype = u32
    lib.mel_model_fp8_row_begin.argtypes = []
    lib.mel_model_fp8_row_begin.restype = None
    lib.mel_model_fp8_row_add.argtypes = [u32]
    lib.mel_model_fp8_row_add.restype = None
    lib.mel_model_fp8_row_exp.argtypes = []
    lib.mel_model_fp8_row_exp.restype = ctypes.c_int
    lib.mel_model_fp8_narrow.argtypes = [u32, ctypes.c_int, ctypes.c_int]
    lib.mel_model_fp8_narrow.restype = u32
    lib.mel_model_fp8_scale_word.argtypes = [ctypes.c_int]
    lib.mel_model_fp8_scale_word.restype = u32

    u64 = ctypes.c_uint64
    lib.mel_model_reset.argtypes = []
    lib.mel_model_mem_write8.argtypes = [u64, ctypes.c_uint8]
    lib.mel_model_mem_read8.argtypes = [u64]
    lib.mel_model_mem_read8.restype = ctypes.c_uint8
    lib.mel_model_mem_write32.argtypes = [u64, u32]
    lib.mel_model_mem_read32.argtypes = [u64]
    lib.mel_model_mem_read32.restype = u32
    lib.mel_model_set_ctx_table_base.argtypes = [u64]
    lib.mel_model_set_num_contexts.argtypes = [ctypes.c_int]
    lib.mel_model_profile_set.argtypes = [ctypes.c_int, ctypes.c_int, u32, u32]
    lib.mel_model_profile_set_table.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, u32]
    lib.mel_model_inject_read_error.argtypes = [u64, u64, ctypes.c_int]
    lib.mel_model_inject_write_error.argtypes = [u64, u64, ctypes.c_int]
    lib.mel_model_inject_entry_write_error.argtypes = [u64, u64, ctypes.c_int, ctypes.c_int,
                                                       ctypes.c_int]
    lib.mel_model_inject_entry_write_error_after.argtypes = [u64, u64, ctypes.c_int, ctypes.c_int,
                                                             ctypes.c_int, ctypes.c_int]
    lib.mel_model_clear_errors.argtypes = []
    lib.mel_model_run_job.argtypes = [ctypes.POINTER(u32), ctypes.c_int, ctypes.POINTER(u32)]
    lib.mel_model_run_job.restype = ctypes.c_int
    lib.mel_model_run_cmd.argtypes = [ctypes.POINTER(u32), ctypes.POINTER(u32)]
    lib.mel_model_run_cmd.restype = ctypes.c_int
    lib.mel_model_abort_cmd.argtypes = [ctypes.POINTER(u32), ctypes.POINTER(u32)]
    lib.mel_model_abort_cmd.restype = ctypes.c_int
    lib.mel_model_run_cmd_desc.argtypes = [ctypes.POINTER(u32), ctypes.c_int, ctypes.c_int,
                                           ctypes.POINTER(u32)]
    lib.mel_model_run_cmd_desc.restype = ctypes.c_int
    lib.mel_model_job_ahead.argtypes = [ctypes.POINTER(u32), ctypes.c_int, ctypes.POINTER(u32)]
    lib.mel_model_job_ahead.restype = ctypes.c_int
    lib.mel_model_context_state.argtypes = [ctypes.c_int]
    lib.mel_model_context_state.restype = ctypes.c_int
    lib.mel_model_ring_images.argtypes = [ctypes.c_int]
    lib.mel_model_ring_image_take.argtypes = [
        ctypes.POINTER(ctypes.c_int), ctypes.POINTER(u32), ctypes.POINTER(ctypes.c_int),
        ctypes.POINTER(u32), ctypes.POINTER(u64), ctypes.POINTER(u64)]
    lib.mel_model_ring_image_take.restype = ctypes.c_int
    return lib


def run_job(lib, desc, version):
    desc_words = (ctypes.c_uint32 * 16)(*desc)
    record = (ctypes.c_uint32 * 4)()
    code = lib.mel_model_run_job(desc_words, version, record)
    return code, list(record)


def run_cmd(lib, cmd):
    cmd_words = (ctypes.c_uint32 * 8)(*cmd)
    record = (ctypes.c_uint32 * 4)()
    code = lib.mel_model_run_cmd(cmd_words, record)
    return code, list(record)


def abort_cmd(lib, cmd):
    cmd_words = (ctypes.c_uint32 * 8)(*cmd)
    record = (ctypes.c_uint32 * 4)()
    code = lib.mel_model_abort_cmd(cmd_words, record)
    return code, list(record)


def run_cmd_desc(lib, desc, ring, index):
    desc_words = (ctypes.c_uint32 * 16)(*desc)
    record = (ctypes.c_uint32 * 4)()
    code = lib.mel_model_run_cmd_desc(desc_words, ring, index, record)
    return code, list(record)


def job_ahead(lib, desc, apply):
    desc_words = (ctypes.c_uint32 * 16)(*desc)
    entry = (ctypes.c_uint32 * 16)()
    needed = lib.mel_model_job_ahead(desc_words, apply, entry)
    return needed, list(entry)
