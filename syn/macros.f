+define+TPZ_MACROS
${TPZ_ROOT}/syn/macros/fakeram7_2048x39.v
${TPZ_ROOT}/syn/macros/fakeram7_256x256.v
${TPZ_ROOT}/syn/macros/fakeregfile_32x46.v
${TPZ_ROOT}/syn/macros/fakeregfile_64x64.v
