+define+TPZ_MACROS
${TPZ_ROOT}/syn/macros/fakeregfile_32x46.v
${TPZ_ROOT}/syn/macros/fakeregfile_64x64.v
